// Filter macros, two banks of 16 ways, each way two 39-bit columns
module ahn_sf_array
  import ahn_pkg::*;
  import ahn_sf_pkg::*;
#(
    // Fewer rows for the proofs
    parameter int unsigned ROWS = SF_ROWS
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_reinit,
    output logic                   o_init_done,
    input  logic                   i_read_valid,
    input  logic                   i_read_bank,
    input  sf_row_t                i_read_row,
    input  logic                   i_write_valid,
    input  logic                   i_write_bank,
    input  sf_row_t                i_write_row,
    input  sf_way_t                i_write_way,
    input  sf_word_t               i_write_word,
    output sf_word_t [SF_WAYS-1:0] o_rdata
);

  localparam int unsigned COLUMNS = SF_MACRO_W / SF_COLUMN_W;

  logic init_busy_r;
  sf_row_t init_row_r;
  logic read_bank_r;
  sf_word_t [SF_BANKS-1:0][SF_WAYS-1:0] bank_rdata;

  // Initialization, every row of both banks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_reinit) begin
      init_busy_r <= 1'b1;
      init_row_r  <= '0;
    end else if (init_busy_r) begin
      init_row_r <= init_row_r + 1'b1;
      if (init_row_r == SF_ROW_W'(ROWS - 1)) begin
        init_busy_r <= 1'b0;
      end
    end
  end

  assign o_init_done = !init_busy_r;

  always_ff @(posedge i_clk) begin
    if (i_read_valid) begin
      read_bank_r <= i_read_bank;
    end
  end

  // Macros
  for (genvar bank = 0; bank < SF_BANKS; bank++) begin : g_bank
    logic bank_read;
    logic bank_write;
    sf_row_t bank_row;
    sf_word_t bank_wdata;

    assign bank_read  = i_read_valid && (i_read_bank == 1'(bank));
    assign bank_write = i_write_valid && (i_write_bank == 1'(bank));
    // The row follows the read, which is known before the drain that yields
    // to it. A bank with neither is disabled, so its row does not matter.
    assign bank_row   = init_busy_r ? init_row_r : (bank_read ? i_read_row : i_write_row);
    assign bank_wdata = init_busy_r ? SF_INVALID_WORD : i_write_word;

    for (genvar way = 0; way < SF_WAYS; way++) begin : g_way
      logic way_write;

      assign way_write = init_busy_r || (bank_write && (i_write_way == SF_WAY_W'(way)));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        ahn_ram_1p #(
            .WIDTH(SF_COLUMN_W),
            .DEPTH(ROWS),
            .MACRO(1'b1)
        ) u_ram (
            .i_clk  (i_clk),
            .i_ce   (way_write || bank_read),
            .i_we   (way_write),
            .i_addr (bank_row),
            .i_wdata(bank_wdata[column*SF_COLUMN_W+:SF_COLUMN_W]),
            .o_rdata(bank_rdata[bank][way][column*SF_COLUMN_W+:SF_COLUMN_W])
        );
      end
    end
  end

  assign o_rdata = bank_rdata[read_bank_r];

`ifndef SYNTHESIS
  logic [ROWS-1:0] init_rows_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_reinit) begin
      init_rows_r <= '0;
    end else if (init_busy_r) begin
      init_rows_r[init_row_r] <= 1'b1;
    end
  end

  a_init_covers_every_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(init_busy_r) |-> (&init_rows_r));
  a_no_access_during_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      init_busy_r |-> !(i_read_valid || i_write_valid));
  a_read_write_other_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_read_valid && i_write_valid) |-> (i_read_bank != i_write_bank));
`endif

endmodule

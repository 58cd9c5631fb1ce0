// One-read one-write RAM wrapper
module ahn_ram_1r1w #(
    parameter int unsigned WIDTH = 256,
    parameter int unsigned DEPTH = 128,
    /* verilator lint_off UNUSEDPARAM */  // only read when built with the platform macros
    parameter bit MACRO = 1'b1,
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata
);

`ifdef AHN_ASAP7_MACROS
  localparam bit USE_MACRO = MACRO;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

`ifdef AHN_ASAP7_MACROS
  localparam int unsigned MACRO_W = 64;
  localparam int unsigned MACRO_DEPTH = 128;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;

  if (MACRO) begin : g_macro
    if (DEPTH != MACRO_DEPTH) begin : g_bad_shape
      $error("ahn_ram_1r1w: no platform macro is %0d words deep", DEPTH);
    end

    logic [COLUMNS*MACRO_W-1:0] wdata_padded;
    logic [COLUMNS*MACRO_W-1:0] rdata_padded;

    assign wdata_padded = (COLUMNS * MACRO_W)'(i_wdata);

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      fakeregfile_128x64 u_macro (
          .rclk     (i_clk),
          .ren_in   (i_re),
          .raddr_in (i_raddr),
          .rdata_out(rdata_padded[column*MACRO_W+:MACRO_W]),
          .wclk     (i_clk),
          .wen_in   (i_we),
          .waddr_in (i_waddr),
          .wdata_in (wdata_padded[column*MACRO_W+:MACRO_W]),
          .wmask_in ({MACRO_W{1'b1}})
      );
    end

    assign o_rdata = rdata_padded[WIDTH-1:0];
  end
`endif

  if (!USE_MACRO) begin : g_array

`ifdef SYNTHESIS
    logic [WIDTH-1:0] storage[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        o_rdata <= storage[i_raddr];
      end
      if (i_we) begin
        storage[i_waddr] <= i_wdata;
      end
    end
`else
    // A word is filled from $urandom the first time it is read before any
    // write, which models random power-up contents without an initial block
    // writing the array (+ahn_ram_zero fills with zero instead). The read
    // comes before the write in the same process, so a read and a write of
    // one address return the old word.
    logic [WIDTH-1:0] storage[logic [ADDR_W-1:0]];
    bit zero_fill;

    initial zero_fill = $test$plusargs("ahn_ram_zero");

    function automatic logic [WIDTH-1:0] random_word();
      logic [WIDTH-1:0] word = '0;
      for (int unsigned lsb = 0; lsb < WIDTH; lsb += 32) begin
        word = (word << 32) | WIDTH'($urandom);
      end
      return word;
    endfunction

    /* verilator lint_off BLKSEQ */  // associative array written with blocking assignments
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        if (!storage.exists(i_raddr)) begin
          storage[i_raddr] = zero_fill ? '0 : random_word();
        end
        o_rdata <= storage[i_raddr];
      end
      if (i_we) begin
        storage[i_waddr] = i_wdata;
      end
    end
    /* verilator lint_on BLKSEQ */
`endif

  end

`ifndef SYNTHESIS
  if (DEPTH < 2 ** ADDR_W) begin : g_range_check
    a_raddr_in_range :
    assert property (@(posedge i_clk) i_re |-> (i_raddr < ADDR_W'(DEPTH)));
    a_waddr_in_range :
    assert property (@(posedge i_clk) i_we |-> (i_waddr < ADDR_W'(DEPTH)));
  end
`endif

endmodule

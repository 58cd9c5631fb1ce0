// Atomic operand store
//
// Every request ID has one 32-byte row for the operand of its atomic. The
// NonCopyBackWrData beat of the operand window (DataID Addr[5]) is written into
// the row one cycle after it arrives, with the bytes outside BE cleared, and
// the other beat is not stored. An error on either beat flags the ID until it
// is allocated again. Reads return the row one cycle later, including a row
// written in the read cycle.
module ahn_operand_store
  import ahn_pkg::*;
  import ahn_atomic_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // ID allocation clears the error flag and records the window's DataID
    input logic i_alloc_valid,
    input id_t  i_alloc_id,
    input logic i_alloc_beat,

    // RXDAT head, taken every cycle
    input logic         i_rxdat_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // routing and response fields belong to the flow owners
    input dat_flit_t    i_rxdat,
    /* verilator lint_on UNUSEDSIGNAL */
    input req_id_mask_t i_expect_operand,

    // Read port
    input  logic  i_read_valid,
    input  id_t   i_read_id,
    output data_t o_read_data,
    output logic  o_read_err
);

  // The register-file macro is 128 words deep, rows 88 to 127 are never used
  localparam int unsigned RAM_DEPTH = 128;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);

  // ------------------------------------------------------------------
  // RXDAT head
  // ------------------------------------------------------------------

  id_t  head_id;
  logic head_accept;
  logic head_err;

  assign head_id = i_rxdat.txn_id[ID_W-1:0];
  assign head_accept = i_rxdat_valid && (i_rxdat.opcode == DAT_NON_COPY_BACK_WR_DATA) &&
      (i_rxdat.txn_id < TXN_W'(NUM_REQ_ID)) && i_expect_operand[head_id];
  assign head_err = (i_rxdat.resp_err == RESPERR_DERR) || (i_rxdat.resp_err == RESPERR_NDERR);

  // ------------------------------------------------------------------
  // Window beat of each ID
  // ------------------------------------------------------------------

  // Not reset, because every ID is allocated before a beat can be taken on it
  req_id_mask_t window_beat_r;

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid && (i_alloc_id < id_t'(NUM_REQ_ID))) begin
      window_beat_r[i_alloc_id] <= i_alloc_beat;
    end
  end

  // ------------------------------------------------------------------
  // Write stage
  // ------------------------------------------------------------------

  logic  write_valid_r;
  id_t   write_id_r;
  logic  write_beat_r;
  be_t   write_be_r;
  data_t write_data_r;
  logic  write_err_r;
  logic  ram_we;
  data_t ram_wdata;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= 1'b0;
    end else begin
      write_valid_r <= head_accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_accept) begin
      write_id_r   <= head_id;
      write_beat_r <= i_rxdat.data_id[0];
      write_be_r   <= i_rxdat.be;
      write_data_r <= i_rxdat.data;
      write_err_r  <= head_err;
    end
  end

  // The window beat is written even with every BE clear, because its clear
  // bytes count as zero and must not leave the ID's previous operand behind.
  assign ram_we = write_valid_r && (write_beat_r == window_beat_r[write_id_r]);

  always_comb begin
    for (int byte_index = 0; byte_index < BE_W; byte_index++) begin
      ram_wdata[byte_index*8+:8] = write_be_r[byte_index] ? write_data_r[byte_index*8+:8] : 8'h00;
    end
  end

  // ------------------------------------------------------------------
  // Error flags
  // ------------------------------------------------------------------

  req_id_mask_t err_r;
  req_id_mask_t err_nxt;

  always_comb begin
    err_nxt = err_r;
    if (i_alloc_valid && (i_alloc_id < id_t'(NUM_REQ_ID))) begin
      err_nxt[i_alloc_id] = 1'b0;
    end
    if (write_valid_r && write_err_r) begin
      err_nxt[write_id_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= '0;
    end else begin
      err_r <= err_nxt;
    end
  end

  // ------------------------------------------------------------------
  // Rows
  // ------------------------------------------------------------------

  data_t ram_rdata;

  ahn_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(RAM_DEPTH),
      .MACRO(1'b1)
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (i_read_valid),
      .i_raddr(RAM_ADDR_W'(i_read_id)),
      .o_rdata(ram_rdata),
      .i_we   (ram_we),
      .i_waddr(RAM_ADDR_W'(write_id_r)),
      .i_wdata(ram_wdata)
  );

  // ------------------------------------------------------------------
  // Read
  // ------------------------------------------------------------------

  // The RAM returns the old row when it is written in the read cycle, so
  // that row is taken from the write stage instead.
  logic  forward_r;
  data_t forward_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      forward_r <= 1'b0;
    end else if (i_read_valid) begin
      forward_r <= ram_we && (write_id_r == i_read_id);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_read_valid && ram_we) begin
      forward_data_r <= ram_wdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_read_err <= 1'b0;
    end else if (i_read_valid) begin
      o_read_err <= err_nxt[i_read_id];
    end
  end

  assign o_read_data = forward_r ? forward_data_r : ram_rdata;

`ifndef SYNTHESIS
  a_read_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_read_valid |-> (i_read_id < id_t'(NUM_REQ_ID)));
  a_write_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_valid_r |-> (write_id_r < id_t'(NUM_REQ_ID)));
  a_alloc_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_valid && write_valid_r |-> (i_alloc_id != write_id_r));
  a_no_sink_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_accept |-> (i_rxdat.txn_id != SINK_DBID));
`endif

endmodule

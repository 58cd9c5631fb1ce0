// Receive buffer of one credited flit channel
module ahn_link_rx #(
    parameter type FLIT_T = logic,
    parameter int unsigned DEPTH = 16,
    parameter int unsigned CREDITS = DEPTH,
    localparam int unsigned OWED_W = $clog2(CREDITS + 1),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  logic  i_credit_enable,
    input  logic  i_valid,
    input  FLIT_T i_flit,
    output logic  o_lcrdv,
    output logic  o_head_valid,
    output FLIT_T o_head,
    input  logic  i_pop
);

  logic [OWED_W-1:0] owed_r;
  logic lcrdv_r;
  logic credit_return;
  logic empty;
  logic full;
  logic [COUNT_W-1:0] count;
  logic [$bits(FLIT_T)-1:0] head_bits;

  // Flit storage
  ahn_fifo #(
      .WIDTH($bits(FLIT_T)),
      .DEPTH(DEPTH)
  ) u_buffer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_valid),
      .i_data (i_flit),
      .i_pop  (i_pop),
      .o_data (head_bits),
      .o_empty(empty),
      .o_full (full),
      .o_count(count)
  );

  assign o_head_valid = !empty;
  assign o_head = FLIT_T'(head_bits);

  // Credit return
  // The full advertisement starts out owed, so it goes back one pulse per cycle
  // as soon as credits are enabled.
  assign credit_return = i_credit_enable && (owed_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r  <= OWED_W'(CREDITS);
      lcrdv_r <= 1'b0;
    end else begin
      owed_r  <= owed_r - OWED_W'(credit_return) + OWED_W'(i_pop);
      lcrdv_r <= credit_return;
    end
  end

  assign o_lcrdv = lcrdv_r;

`ifndef SYNTHESIS
  initial begin
    assert (CREDITS <= DEPTH)
    else $fatal(1, "ahn_link_rx: CREDITS exceeds DEPTH");
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !full || i_pop);
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_head_valid);
  a_owed_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owed_r <= OWED_W'(CREDITS));
  a_credit_balance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(owed_r) + 32'(count) <= CREDITS);
`endif

  // Credits lent at the ports
  // Credits returned on o_lcrdv and not yet spent by the sender, plus the
  // flits in the buffer, never pass CREDITS. Counted from the ports only,
  // in simulation and in make formal. The counters have a spare bit, so an excess
  // shows before it could wrap.
`ifndef SYNTHESIS
  `define AHN_LINK_RX_CREDIT_CHECK
`endif
`ifdef FORMAL
  `define AHN_LINK_RX_CREDIT_CHECK
`endif
`ifdef AHN_LINK_RX_CREDIT_CHECK
  logic [COUNT_W:0] lent_credits_r;
  logic [COUNT_W:0] buffered_flits_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lent_credits_r   <= '0;
      buffered_flits_r <= '0;
    end else begin
      lent_credits_r   <= lent_credits_r + (COUNT_W + 1)'(o_lcrdv) - (COUNT_W + 1)'(i_valid);
      buffered_flits_r <= buffered_flits_r + (COUNT_W + 1)'(i_valid) - (COUNT_W + 1)'(i_pop);
    end
  end

  a_flit_on_lent_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_valid || (lent_credits_r != '0));
  a_lent_within_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(lent_credits_r) + 32'(buffered_flits_r) <= CREDITS);
  `undef AHN_LINK_RX_CREDIT_CHECK
`endif

endmodule

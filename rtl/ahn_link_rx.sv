// Receive buffer of one credited flit channel
module ahn_link_rx #(
    parameter type FLIT_T = logic,
    parameter int unsigned DEPTH = 16,
    parameter int unsigned CREDITS = DEPTH,
    localparam int unsigned OWED_W = $clog2(CREDITS + 1),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned STORED_COUNT_W = $clog2(DEPTH)
) (
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  logic  i_credit_enable,
    input  logic  i_valid,
    input  FLIT_T i_flit,
    output logic  o_lcrdv,
    output logic  o_head_valid,
    output FLIT_T o_head,
    output logic  o_next_load,
    output FLIT_T o_next,
    input  logic  i_pop
);

  logic [OWED_W-1:0] owed_r;
  logic lcrdv_r;
  logic credit_return;
  logic full;
  logic [COUNT_W-1:0] count;

  // The head flit sits in a register of its own, so that the logic behind
  // o_head starts at a flop and not at the buffer's read mux. A flit that
  // finds the buffer empty goes straight to the head, which keeps the
  // latency of the plain buffer.
  logic head_valid_r;
  FLIT_T head_r;
  logic head_load;
  logic stored_push;
  logic stored_pop;
  logic stored_empty;
  /* verilator lint_off UNUSEDSIGNAL */  // the count covers the head too
  logic stored_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [STORED_COUNT_W-1:0] stored_count;
  logic [$bits(FLIT_T)-1:0] stored_bits;

  // Flits behind the head
  assign head_load   = !head_valid_r || i_pop;
  assign stored_pop  = head_load && !stored_empty;
  assign stored_push = i_valid && !(head_load && stored_empty);

  ahn_fifo #(
      .WIDTH($bits(FLIT_T)),
      .DEPTH(DEPTH - 1)
  ) u_buffer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (stored_push),
      .i_data (i_flit),
      .i_pop  (stored_pop),
      .o_data (stored_bits),
      .o_empty(stored_empty),
      .o_full (stored_full),
      .o_count(stored_count)
  );

  // Head
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
    end else if (head_load) begin
      head_valid_r <= !stored_empty || i_valid;
    end
  end

  // The flit the head takes at the end of the cycle is also put out, so that
  // the reader can decode it a cycle ahead.
  assign o_next_load = head_load && (!stored_empty || i_valid);
  assign o_next = stored_empty ? i_flit : FLIT_T'(stored_bits);

  always_ff @(posedge i_clk) begin
    if (o_next_load) begin
      head_r <= o_next;
    end
  end

  assign o_head_valid = head_valid_r;
  assign o_head = head_r;
  assign count = stored_count + COUNT_W'(head_valid_r);
  assign full = count == COUNT_W'(DEPTH);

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
    assert (DEPTH >= 2)
    else $fatal(1, "ahn_link_rx: DEPTH must be at least 2");
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !full || i_pop);
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_head_valid);
  a_owed_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owed_r <= OWED_W'(CREDITS));
  a_head_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !stored_empty |-> head_valid_r);
  a_next_is_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_next_load |=> o_head_valid && (o_head == $past(
      o_next
  )));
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

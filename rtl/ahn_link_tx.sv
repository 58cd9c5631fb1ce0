// Transmit side of one credited flit channel
module ahn_link_tx
  import ahn_pkg::*;
#(
    parameter type FLIT_T = logic,
    parameter int unsigned NUM_SRC = 2,
    localparam int unsigned SRC_W = (NUM_SRC > 1) ? $clog2(NUM_SRC) : 1
) (
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  logic  i_src_valid[NUM_SRC],
    input  FLIT_T i_src_flit [NUM_SRC],
    output logic  o_src_ready[NUM_SRC],
    output logic  o_valid,
    output FLIT_T o_flit,
    input  logic  i_lcrdv
);

  logic [TX_CREDIT_W-1:0] credit_r;
  logic [SRC_W-1:0] next_src_r;
  logic valid_r;
  FLIT_T flit_r;

  logic [NUM_SRC-1:0] request;
  logic [NUM_SRC-1:0] request_upper;
  logic [SRC_W-1:0] winner;
  logic found;
  logic send;
  logic [NUM_SRC-1:0] ready;

  // Round robin from the source after the last winner
  always_comb begin
    for (int i = 0; i < NUM_SRC; i++) begin
      request[i] = i_src_valid[i];
      request_upper[i] = i_src_valid[i] && (SRC_W'(i) >= next_src_r);
    end

    winner = '0;
    found  = 1'b0;
    for (int i = NUM_SRC - 1; i >= 0; i--) begin
      if (request[i]) begin
        winner = SRC_W'(i);
        found  = 1'b1;
      end
    end
    for (int i = NUM_SRC - 1; i >= 0; i--) begin
      if (request_upper[i]) begin
        winner = SRC_W'(i);
      end
    end
  end

  assign send = found && (credit_r != '0);

  always_comb begin
    for (int i = 0; i < NUM_SRC; i++) begin
      ready[i] = send && (winner == SRC_W'(i));
      o_src_ready[i] = ready[i];
    end
  end

  // Credits and pointer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r   <= '0;
      next_src_r <= '0;
      valid_r    <= 1'b0;
    end else begin
      credit_r <= credit_r - TX_CREDIT_W'(send) + TX_CREDIT_W'(i_lcrdv);
      valid_r  <= send;
      if (send) begin
        next_src_r <= (winner == SRC_W'(NUM_SRC - 1)) ? '0 : winner + 1'b1;
      end
    end
  end

  // Output register
  always_ff @(posedge i_clk) begin
    if (send) begin
      flit_r <= i_src_flit[winner];
    end
  end

  assign o_valid = valid_r;
  assign o_flit  = flit_r;

`ifndef SYNTHESIS
  a_credit_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) send |-> credit_r != '0);
  a_credit_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_lcrdv |-> (credit_r != TX_CREDIT_W'(TX_CREDIT_MAX)) || send);
  a_one_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(ready));
`endif

  // Credits held at the ports
  // Every flit on o_valid spends a credit that arrived on i_lcrdv in an
  // earlier cycle. Counted from the ports only, in simulation and in make
  // formal.
`ifndef SYNTHESIS
  `define AHN_LINK_TX_CREDIT_CHECK
`endif
`ifdef FORMAL
  `define AHN_LINK_TX_CREDIT_CHECK
`endif
`ifdef AHN_LINK_TX_CREDIT_CHECK
  logic [TX_CREDIT_W:0] held_credits_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_credits_r <= '0;
    end else begin
      held_credits_r <= held_credits_r + (TX_CREDIT_W + 1)'(i_lcrdv) - (TX_CREDIT_W + 1)'(o_valid);
    end
  end

  a_flit_on_held_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid || (held_credits_r != '0));
  `undef AHN_LINK_TX_CREDIT_CHECK
`endif

endmodule

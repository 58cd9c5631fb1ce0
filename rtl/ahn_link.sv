// Receive buffers and transmit ports of the fabric link layer
module ahn_link
  import ahn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // RXREQ returns no credit until the filter has initialized
    input  logic      i_rxreq_credit_enable,
    input  logic      i_rxreq_valid,
    input  req_flit_t i_rxreq_flit,
    output logic      o_rxreq_lcrdv,
    output logic      o_rxreq_head_valid,
    output req_flit_t o_rxreq_head,
    output logic      o_rxreq_next_load,
    output req_flit_t o_rxreq_next,
    input  logic      i_rxreq_pop,

    // RXRSP and RXDAT heads, popped every cycle
    input  logic      i_rxrsp_valid,
    input  rsp_flit_t i_rxrsp_flit,
    output logic      o_rxrsp_lcrdv,
    output logic      o_rxrsp_valid,
    output rsp_flit_t o_rxrsp,
    input  logic      i_rxdat_valid,
    input  dat_flit_t i_rxdat_flit,
    output logic      o_rxdat_lcrdv,
    output logic      o_rxdat_valid,
    output dat_flit_t o_rxdat,

    // TXREQ
    input  logic      i_txreq_src_valid[1],
    input  req_flit_t i_txreq_src_flit [1],
    output logic      o_txreq_src_ready[1],
    output logic      o_txreq_valid,
    output req_flit_t o_txreq_flit,
    input  logic      i_txreq_lcrdv,

    // TXRSP
    input  logic      i_txrsp_src_valid[2],
    input  rsp_flit_t i_txrsp_src_flit [2],
    output logic      o_txrsp_src_ready[2],
    output logic      o_txrsp_valid,
    output rsp_flit_t o_txrsp_flit,
    input  logic      i_txrsp_lcrdv,

    // TXSNP
    input  logic      i_txsnp_src_valid[1],
    input  snp_flit_t i_txsnp_src_flit [1],
    output logic      o_txsnp_src_ready[1],
    output logic      o_txsnp_valid,
    output snp_flit_t o_txsnp_flit,
    input  logic      i_txsnp_lcrdv,

    // TXDAT
    input  logic      i_txdat_src_valid[1],
    input  dat_flit_t i_txdat_src_flit [1],
    output logic      o_txdat_src_ready[1],
    output logic      o_txdat_valid,
    output dat_flit_t o_txdat_flit,
    input  logic      i_txdat_lcrdv
);

  // Receive buffers
  /* verilator lint_off UNUSEDSIGNAL */  // only the ingress decodes its head a cycle ahead
  logic rxrsp_next_load;
  rsp_flit_t rxrsp_next;
  logic rxdat_next_load;
  dat_flit_t rxdat_next;
  /* verilator lint_on UNUSEDSIGNAL */

  ahn_link_rx #(
      .FLIT_T (req_flit_t),
      .DEPTH  (REQ_QUEUE_DEPTH),
      .CREDITS(RXREQ_CREDITS)
  ) u_rxreq (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_credit_enable(i_rxreq_credit_enable),
      .i_valid        (i_rxreq_valid),
      .i_flit         (i_rxreq_flit),
      .o_lcrdv        (o_rxreq_lcrdv),
      .o_head_valid   (o_rxreq_head_valid),
      .o_head         (o_rxreq_head),
      .o_next_load    (o_rxreq_next_load),
      .o_next         (o_rxreq_next),
      .i_pop          (i_rxreq_pop)
  );

  ahn_link_rx #(
      .FLIT_T (rsp_flit_t),
      .DEPTH  (RXRSP_CREDITS),
      .CREDITS(RXRSP_CREDITS)
  ) u_rxrsp (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_credit_enable(1'b1),
      .i_valid        (i_rxrsp_valid),
      .i_flit         (i_rxrsp_flit),
      .o_lcrdv        (o_rxrsp_lcrdv),
      .o_head_valid   (o_rxrsp_valid),
      .o_head         (o_rxrsp),
      .o_next_load    (rxrsp_next_load),
      .o_next         (rxrsp_next),
      .i_pop          (o_rxrsp_valid)
  );

  ahn_link_rx #(
      .FLIT_T (dat_flit_t),
      .DEPTH  (RXDAT_CREDITS),
      .CREDITS(RXDAT_CREDITS)
  ) u_rxdat (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_credit_enable(1'b1),
      .i_valid        (i_rxdat_valid),
      .i_flit         (i_rxdat_flit),
      .o_lcrdv        (o_rxdat_lcrdv),
      .o_head_valid   (o_rxdat_valid),
      .o_head         (o_rxdat),
      .o_next_load    (rxdat_next_load),
      .o_next         (rxdat_next),
      .i_pop          (o_rxdat_valid)
  );

  // Transmit ports
  ahn_link_tx #(
      .FLIT_T (req_flit_t),
      .NUM_SRC(1)
  ) u_txreq (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_src_valid(i_txreq_src_valid),
      .i_src_flit (i_txreq_src_flit),
      .o_src_ready(o_txreq_src_ready),
      .o_valid    (o_txreq_valid),
      .o_flit     (o_txreq_flit),
      .i_lcrdv    (i_txreq_lcrdv)
  );

  ahn_link_tx #(
      .FLIT_T (rsp_flit_t),
      .NUM_SRC(2)
  ) u_txrsp (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_src_valid(i_txrsp_src_valid),
      .i_src_flit (i_txrsp_src_flit),
      .o_src_ready(o_txrsp_src_ready),
      .o_valid    (o_txrsp_valid),
      .o_flit     (o_txrsp_flit),
      .i_lcrdv    (i_txrsp_lcrdv)
  );

  ahn_link_tx #(
      .FLIT_T (snp_flit_t),
      .NUM_SRC(1)
  ) u_txsnp (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_src_valid(i_txsnp_src_valid),
      .i_src_flit (i_txsnp_src_flit),
      .o_src_ready(o_txsnp_src_ready),
      .o_valid    (o_txsnp_valid),
      .o_flit     (o_txsnp_flit),
      .i_lcrdv    (i_txsnp_lcrdv)
  );

  ahn_link_tx #(
      .FLIT_T (dat_flit_t),
      .NUM_SRC(1)
  ) u_txdat (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_src_valid(i_txdat_src_valid),
      .i_src_flit (i_txdat_src_flit),
      .o_src_ready(o_txdat_src_ready),
      .o_valid    (o_txdat_valid),
      .o_flit     (o_txdat_flit),
      .i_lcrdv    (i_txdat_lcrdv)
  );

endmodule

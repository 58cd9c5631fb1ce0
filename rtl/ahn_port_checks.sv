// Protocol checks on the ports of ahn_top. The checks see the ports only, so
// a gate-level testbench can place the same module beside the netlist. Its
// ports carry the names of the ahn_top ports they watch, so ahn_top connects
// it with .* and a testbench can do the same. Icarus, which runs the netlist,
// parses no concurrent assertion, so it gets only the check of unknown
// outputs, and Verilator, which has two states, gets everything else.
module ahn_port_checks
  import ahn_pkg::*;
#(
    parameter mem_port_e MEM_PORT = MEM_PORT_MESH
) (
    input logic i_clk,
    input logic i_rst_n,

    // Flit channels
    input logic i_rxreq_valid,
    input logic o_rxreq_lcrdv,
    input logic i_rxrsp_valid,
    input logic o_rxrsp_lcrdv,
    input logic i_rxdat_valid,
    input logic o_rxdat_lcrdv,
    input logic o_txreq_valid,
    input logic i_txreq_lcrdv,
    input logic o_txrsp_valid,
    input logic i_txrsp_lcrdv,
    input logic o_txsnp_valid,
    input logic i_txsnp_lcrdv,
    input logic o_txdat_valid,
    input logic i_txdat_lcrdv,

    // AXI4
    input logic                  o_axi_awvalid,
    input logic                  i_axi_awready,
    input logic  [AXI_WID_W-1:0] o_axi_awid,
    input pa_t                   o_axi_awaddr,
    input logic  [          7:0] o_axi_awlen,
    input logic  [          2:0] o_axi_awsize,
    input logic  [          1:0] o_axi_awburst,
    input logic  [          3:0] o_axi_awcache,
    input logic  [          2:0] o_axi_awprot,
    input qos_t                  o_axi_awqos,
    input logic                  o_axi_wvalid,
    input logic                  i_axi_wready,
    input data_t                 o_axi_wdata,
    input be_t                   o_axi_wstrb,
    input logic                  o_axi_wlast,
    input logic                  i_axi_bvalid,
    input logic                  o_axi_bready,
    input logic  [AXI_WID_W-1:0] i_axi_bid,
    input logic  [          1:0] i_axi_bresp,
    input logic                  o_axi_arvalid,
    input logic                  i_axi_arready,
    input logic  [AXI_RID_W-1:0] o_axi_arid,
    input pa_t                   o_axi_araddr,
    input logic  [          7:0] o_axi_arlen,
    input logic  [          2:0] o_axi_arsize,
    input logic  [          1:0] o_axi_arburst,
    input logic  [          3:0] o_axi_arcache,
    input logic  [          2:0] o_axi_arprot,
    input qos_t                  o_axi_arqos,
    input logic                  i_axi_rvalid,
    input logic                  o_axi_rready,
    input logic  [AXI_RID_W-1:0] i_axi_rid,
    input data_t                 i_axi_rdata,
    input logic  [          1:0] i_axi_rresp,
    input logic                  i_axi_rlast,

    // APB4 and interrupt
    input logic                  i_apb_psel,
    input logic                  i_apb_penable,
    input logic                  i_apb_pwrite,
    input logic [APB_ADDR_W-1:0] i_apb_paddr,
    input logic [          31:0] i_apb_pwdata,
    input logic [           3:0] i_apb_pstrb,
    input logic [           2:0] i_apb_pprot,
    input logic                  o_apb_pready,
    input logic                  o_apb_pslverr,
    input logic                  o_irq
);

`ifndef SYNTHESIS
  localparam int unsigned RESET_LATENCY = RESET_STAGES;

  logic [14:0] control_out;
  logic [RESET_LATENCY-1:0] rst_delay;
  logic block_rst_n;
  logic peer_rst_n;
  int reset_cycles;

  // Valids, readies and credit returns
  assign control_out = {
    o_rxreq_lcrdv,
    o_rxrsp_lcrdv,
    o_rxdat_lcrdv,
    o_txreq_valid,
    o_txrsp_valid,
    o_txsnp_valid,
    o_txdat_valid,
    o_axi_awvalid,
    o_axi_wvalid,
    o_axi_bready,
    o_axi_arvalid,
    o_axi_rready,
    o_apb_pready,
    o_apb_pslverr,
    o_irq
  };

  // Reset as the logic inside sees it
  always @(posedge i_clk) begin
    rst_delay <= {rst_delay[RESET_LATENCY-2:0], i_rst_n};
    reset_cycles <= i_rst_n ? 0 : reset_cycles + int'(reset_cycles <= RESET_LATENCY);
  end

  assign block_rst_n = rst_delay[RESET_LATENCY-1];

  // The requesters, the mesh and the memory are reset with the block, so the
  // checks of what they drive stop at the first edge that samples i_rst_n low,
  // two cycles before the block's own reset, and resume with the block.
  assign peer_rst_n = i_rst_n && (&rst_delay);

`ifndef __ICARUS__
  localparam int unsigned NUM_TX = 4;
  localparam int unsigned NUM_RX = 3;

  logic [NUM_TX-1:0] tx_valid;
  logic [NUM_TX-1:0] tx_lcrdv;
  logic [NUM_RX-1:0] rx_valid;
  logic [NUM_RX-1:0] rx_lcrdv;
  int tx_credits_r[NUM_TX];
  int rx_credits_r[NUM_RX];

  assign tx_valid = {o_txdat_valid, o_txsnp_valid, o_txrsp_valid, o_txreq_valid};
  assign tx_lcrdv = {i_txdat_lcrdv, i_txsnp_lcrdv, i_txrsp_lcrdv, i_txreq_lcrdv};
  assign rx_valid = {i_rxdat_valid, i_rxrsp_valid, i_rxreq_valid};
  assign rx_lcrdv = {o_rxdat_lcrdv, o_rxrsp_lcrdv, o_rxreq_lcrdv};

  // Credits each RX channel advertises
  function automatic int rx_credits(input int channel);
    unique case (channel)
      0: rx_credits = RXREQ_CREDITS;
      1: rx_credits = RXRSP_CREDITS;
      default: rx_credits = RXDAT_CREDITS;
    endcase
  endfunction

  // Link credits
  // A flit needs a credit returned in an earlier cycle, so a return in the
  // cycle of the flit does not count. Both sides count from zero after reset.
  always_ff @(posedge i_clk) begin
    for (int channel = 0; channel < NUM_TX; channel++) begin
      if (!block_rst_n) begin
        tx_credits_r[channel] <= 0;
      end else begin
        tx_credits_r[channel] <= tx_credits_r[channel] + int'(tx_lcrdv[channel]) -
            int'(tx_valid[channel]);
      end
    end
    for (int channel = 0; channel < NUM_RX; channel++) begin
      if (!block_rst_n) begin
        rx_credits_r[channel] <= 0;
      end else begin
        rx_credits_r[channel] <= rx_credits_r[channel] + int'(rx_lcrdv[channel]) -
            int'(rx_valid[channel]);
      end
    end
  end

  for (genvar channel = 0; channel < NUM_TX; channel++) begin : g_tx_credit
    a_tx_credit_held :
    assert property (@(posedge i_clk) disable iff (!block_rst_n)
      tx_valid[channel] |-> tx_credits_r[channel] > 0);
  end

  for (genvar channel = 0; channel < NUM_RX; channel++) begin : g_rx_credit
    a_rx_credit_bound :
    assert property (@(posedge i_clk) disable iff (!block_rst_n)
      rx_credits_r[channel] + int'(rx_lcrdv[channel]) - int'(rx_valid[channel]) <=
        rx_credits(
        channel
    ));
    a_rx_sender_credit_held :
    assert property (@(posedge i_clk) disable iff (!peer_rst_n)
      rx_valid[channel] |-> rx_credits_r[channel] > 0);
  end

  // Reset
  // PREADY follows the reset copy of the registers, so it is low from the
  // third cycle of reset on. The other outputs follow a cycle later, once
  // the flops behind them have taken their reset values.
  a_reset_quiet :
  assert property (@(posedge i_clk) reset_cycles > RESET_LATENCY |-> control_out == '0);
  a_reset_no_pready :
  assert property (@(posedge i_clk) reset_cycles >= RESET_LATENCY |-> !o_apb_pready);

  // APB4 requester
  a_apb_enable_selected :
  assert property (@(posedge i_clk) disable iff (!peer_rst_n) i_apb_penable |-> i_apb_psel);
  a_apb_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!peer_rst_n)
    i_apb_psel && !i_apb_penable |=> i_apb_psel && i_apb_penable && $stable(
      {i_apb_pwrite, i_apb_paddr, i_apb_pwdata, i_apb_pstrb, i_apb_pprot}
  ));
  a_apb_access_held :
  assert property (@(posedge i_clk) disable iff (!peer_rst_n)
    i_apb_psel && i_apb_penable && !o_apb_pready |=> i_apb_psel && i_apb_penable && $stable(
      {i_apb_pwrite, i_apb_paddr, i_apb_pwdata, i_apb_pstrb, i_apb_pprot}
  ));
  a_apb_access_ends :
  assert property (@(posedge i_clk) disable iff (!peer_rst_n)
    i_apb_psel && i_apb_penable && o_apb_pready |=> !i_apb_penable);

  // APB4 completer
  a_apb_no_wait :
  assert property (@(posedge i_clk) disable iff (!block_rst_n)
    i_apb_psel && i_apb_penable |-> o_apb_pready);
  a_apb_slverr_in_access :
  assert property (@(posedge i_clk) disable iff (!block_rst_n)
    o_apb_pslverr |-> i_apb_psel && i_apb_penable && o_apb_pready);

  // AXI4 manager
  if (MEM_PORT == MEM_PORT_AXI) begin : g_axi
    logic aw_beat;
    logic ar_beat;
    logic w_beat_r;

    assign aw_beat = o_axi_awvalid && i_axi_awready;
    assign ar_beat = o_axi_arvalid && i_axi_arready;

    always_ff @(posedge i_clk) begin
      if (!block_rst_n) begin
        w_beat_r <= 1'b0;
      end else if (o_axi_wvalid && i_axi_wready) begin
        w_beat_r <= !w_beat_r;
      end
    end

    a_aw_held :
    assert property (@(posedge i_clk) disable iff (!block_rst_n)
      o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
        {
          o_axi_awid,
          o_axi_awaddr,
          o_axi_awlen,
          o_axi_awsize,
          o_axi_awburst,
          o_axi_awcache,
          o_axi_awprot,
          o_axi_awqos
        }
    ));
    a_w_held :
    assert property (@(posedge i_clk) disable iff (!block_rst_n)
      o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(
        {o_axi_wdata, o_axi_wstrb, o_axi_wlast}
    ));
    a_ar_held :
    assert property (@(posedge i_clk) disable iff (!block_rst_n)
      o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
        {
          o_axi_arid,
          o_axi_araddr,
          o_axi_arlen,
          o_axi_arsize,
          o_axi_arburst,
          o_axi_arcache,
          o_axi_arprot,
          o_axi_arqos
        }
    ));

    // One line per burst, two beats of 32 bytes
    a_aw_line_burst :
    assert property (@(posedge i_clk) disable iff (!block_rst_n)
      aw_beat |-> o_axi_awaddr[LINE_OFFSET_W-1:0] == '0 && o_axi_awlen == 8'd1 &&
        o_axi_awsize == 3'd5 && o_axi_awburst == 2'b01 && o_axi_awcache == 4'b0011 &&
        o_axi_awprot == '0);
    a_ar_line_burst :
    assert property (@(posedge i_clk) disable iff (!block_rst_n)
      ar_beat |-> o_axi_araddr[LINE_OFFSET_W-1:0] == '0 && o_axi_arlen == 8'd1 &&
        o_axi_arsize == 3'd5 && o_axi_arburst == 2'b01 && o_axi_arcache == 4'b0011 &&
        o_axi_arprot == '0);
    a_wlast_second_beat :
    assert property (@(posedge i_clk) disable iff (!block_rst_n)
      o_axi_wvalid |-> o_axi_wlast == w_beat_r);
    a_txreq_idle :
    assert property (@(posedge i_clk) disable iff (!block_rst_n) !o_txreq_valid);

    // Memory side of the testbench
    a_b_held :
    assert property (@(posedge i_clk) disable iff (!peer_rst_n)
      i_axi_bvalid && !o_axi_bready |=> i_axi_bvalid && $stable(
        {i_axi_bid, i_axi_bresp}
    ));
    a_r_held :
    assert property (@(posedge i_clk) disable iff (!peer_rst_n)
      i_axi_rvalid && !o_axi_rready |=> i_axi_rvalid && $stable(
        {i_axi_rid, i_axi_rdata, i_axi_rresp, i_axi_rlast}
    ));
  end else begin : g_mesh
    a_axi_zero :
    assert property (@(posedge i_clk) disable iff (!block_rst_n)
      {
        o_axi_awvalid,
        o_axi_awid,
        o_axi_awaddr,
        o_axi_awlen,
        o_axi_awsize,
        o_axi_awburst,
        o_axi_awcache,
        o_axi_awprot,
        o_axi_awqos,
        o_axi_wvalid,
        o_axi_wdata,
        o_axi_wstrb,
        o_axi_wlast,
        o_axi_bready,
        o_axi_arvalid,
        o_axi_arid,
        o_axi_araddr,
        o_axi_arlen,
        o_axi_arsize,
        o_axi_arburst,
        o_axi_arcache,
        o_axi_arprot,
        o_axi_arqos,
        o_axi_rready
      } == '0);

    /* verilator lint_off UNUSEDSIGNAL */
    // The AXI inputs are ignored in this build.
    logic unused_axi;
    assign unused_axi = ^{i_axi_awready, i_axi_wready, i_axi_arready, i_axi_bvalid, i_axi_bid,
                          i_axi_bresp, i_axi_rvalid, i_axi_rid, i_axi_rdata, i_axi_rresp, i_axi_rlast};
    /* verilator lint_on UNUSEDSIGNAL */
  end

`endif

  // Known outputs
  // A two-state simulator such as Verilator never sees an unknown, so this
  // check is left to four-state simulators such as Icarus, which in turn skip
  // the concurrent checks above.
`ifndef VERILATOR
  always @(posedge i_clk) begin
    if (block_rst_n && $isunknown(control_out)) begin
      $error("ahn_top: unknown valid, ready or credit output %b after reset", control_out);
    end
  end
`endif
`endif

endmodule

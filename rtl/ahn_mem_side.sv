// Memory port of the build, with the outputs of the other build held idle
module ahn_mem_side
  import ahn_pkg::*;
#(
    parameter mem_port_e MEM_PORT = MEM_PORT_MESH
) (
    input logic  i_clk,
    input logic  i_rst_n,
    input node_t i_home_nid,
    input node_t i_sn_nid,

    // Requests
    input  logic     i_trk_req_valid,
    input  mem_req_t i_trk_req,
    output logic     o_trk_req_ready,
    input  logic     i_binv_req_valid,
    input  mem_req_t i_binv_req,
    output logic     o_binv_req_ready,

    output logic      o_done_valid,
    output mem_done_t o_done,

    input logic          i_retire_valid,
    input retire_t       i_retire,
    input logic          i_found_valid,
    input hazard_found_t i_found,
    input logic [NUM_REQ_ID-1:0][NUM_PART-1:0] i_waiter_part,
    input logic [NUM_REQ_ID-1:0][NUM_PART-1:0] i_waiter_top,
    output logic [NUM_PART-1:0] o_debt,
    output logic                o_issue_valid,
    output mem_req_t            o_issue,

    // Fabric, MESH build
    output logic      o_txreq_valid,
    output req_flit_t o_txreq,
    input  logic      i_txreq_ready,
    input  logic      i_rxrsp_valid,
    input  rsp_flit_t i_rxrsp,
    input  logic      i_rxdat_valid,
    input  dat_flit_t i_rxdat,
    output id_mask_t  o_expect_mem_data,

    // Data buffer
    output logic      o_send_valid,
    output dat_send_t o_send,
    input  logic      i_send_ready,
    input  logic      i_sent_valid,
    input  dat_sent_t i_sent,
    output logic      o_mem_valid,
    output id_t       o_mem_id,
    output logic      o_mem_beat,
    output data_t     o_mem_data,
    input  logic      i_mem_ready,
    input  logic      i_w_valid,
    input  data_t     i_w_data,
    input  be_t       i_w_strb,
    input  logic      i_w_last,
    output logic      o_w_ready,

    // AXI4 write address
    output logic                 o_axi_awvalid,
    input  logic                 i_axi_awready,
    output logic [AXI_WID_W-1:0] o_axi_awid,
    output pa_t                  o_axi_awaddr,
    output logic [          7:0] o_axi_awlen,
    output logic [          2:0] o_axi_awsize,
    output logic [          1:0] o_axi_awburst,
    output logic [          3:0] o_axi_awcache,
    output logic [          2:0] o_axi_awprot,
    output qos_t                 o_axi_awqos,

    // AXI4 write data
    output logic  o_axi_wvalid,
    input  logic  i_axi_wready,
    output data_t o_axi_wdata,
    output be_t   o_axi_wstrb,
    output logic  o_axi_wlast,

    // AXI4 write response
    input  logic                 i_axi_bvalid,
    output logic                 o_axi_bready,
    input  logic [AXI_WID_W-1:0] i_axi_bid,
    input  logic [          1:0] i_axi_bresp,

    // AXI4 read address
    output logic                 o_axi_arvalid,
    input  logic                 i_axi_arready,
    output logic [AXI_RID_W-1:0] o_axi_arid,
    output pa_t                  o_axi_araddr,
    output logic [          7:0] o_axi_arlen,
    output logic [          2:0] o_axi_arsize,
    output logic [          1:0] o_axi_arburst,
    output logic [          3:0] o_axi_arcache,
    output logic [          2:0] o_axi_arprot,
    output qos_t                 o_axi_arqos,

    // AXI4 read data
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,
    input  logic  [AXI_RID_W-1:0] i_axi_rid,
    input  data_t                 i_axi_rdata,
    input  logic  [          1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,

    input  cfg_t       i_cfg,
    output err_event_t o_err
);

  if (MEM_PORT == MEM_PORT_MESH) begin : g_mesh
    ahn_memport_mesh u_memport (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_home_nid       (i_home_nid),
        .i_sn_nid         (i_sn_nid),
        .i_trk_req_valid  (i_trk_req_valid),
        .i_trk_req        (i_trk_req),
        .o_trk_req_ready  (o_trk_req_ready),
        .i_binv_req_valid (i_binv_req_valid),
        .i_binv_req       (i_binv_req),
        .o_binv_req_ready (o_binv_req_ready),
        .o_done_valid     (o_done_valid),
        .o_done           (o_done),
        .o_txreq_valid    (o_txreq_valid),
        .o_txreq          (o_txreq),
        .i_txreq_ready    (i_txreq_ready),
        .i_rxrsp_valid    (i_rxrsp_valid),
        .i_rxrsp          (i_rxrsp),
        .i_rxdat_valid    (i_rxdat_valid),
        .i_rxdat          (i_rxdat),
        .o_send_valid     (o_send_valid),
        .o_send           (o_send),
        .i_send_ready     (i_send_ready),
        .i_sent_valid     (i_sent_valid),
        .i_sent           (i_sent),
        .i_retire_valid   (i_retire_valid),
        .i_retire         (i_retire),
        .i_found_valid    (i_found_valid),
        .i_found          (i_found),
        .i_waiter_part    (i_waiter_part),
        .i_waiter_top     (i_waiter_top),
        .o_debt           (o_debt),
        .o_issue_valid    (o_issue_valid),
        .o_issue          (o_issue),
        .o_expect_mem_data(o_expect_mem_data),
        .i_cfg            (i_cfg),
        .o_err            (o_err)
    );

    // The AXI port is idle in this build
    assign o_axi_awvalid = 1'b0;
    assign o_axi_awid = '0;
    assign o_axi_awaddr = '0;
    assign o_axi_awlen = '0;
    assign o_axi_awsize = '0;
    assign o_axi_awburst = '0;
    assign o_axi_awcache = '0;
    assign o_axi_awprot = '0;
    assign o_axi_awqos = '0;
    assign o_axi_bready = 1'b0;
    assign o_axi_arvalid = 1'b0;
    assign o_axi_arid = '0;
    assign o_axi_araddr = '0;
    assign o_axi_arlen = '0;
    assign o_axi_arsize = '0;
    assign o_axi_arburst = '0;
    assign o_axi_arcache = '0;
    assign o_axi_arprot = '0;
    assign o_axi_arqos = '0;
    assign o_axi_rready = 1'b0;
    assign o_mem_valid = 1'b0;
    assign o_mem_id = '0;
    assign o_mem_beat = 1'b0;
    assign o_mem_data = '0;
    assign o_w_ready = 1'b0;

    /* verilator lint_off UNUSEDSIGNAL */
    // The AXI inputs and the buffer's read-beat port are not used here.
    logic unused_axi;
    assign unused_axi = ^{i_axi_awready, i_axi_wready, i_axi_bvalid, i_axi_bid, i_axi_bresp,
                          i_axi_arready, i_axi_rvalid, i_axi_rid, i_axi_rdata, i_axi_rresp,
                          i_axi_rlast, i_mem_ready};
    /* verilator lint_on UNUSEDSIGNAL */
  end else begin : g_axi
    ahn_memport_axi u_memport (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_home_nid      (i_home_nid),
        .i_trk_req_valid (i_trk_req_valid),
        .i_trk_req       (i_trk_req),
        .o_trk_req_ready (o_trk_req_ready),
        .i_binv_req_valid(i_binv_req_valid),
        .i_binv_req      (i_binv_req),
        .o_binv_req_ready(o_binv_req_ready),
        .o_done_valid    (o_done_valid),
        .o_done          (o_done),
        .i_retire_valid  (i_retire_valid),
        .i_retire        (i_retire),
        .i_found_valid   (i_found_valid),
        .i_found         (i_found),
        .i_waiter_part   (i_waiter_part),
        .i_waiter_top    (i_waiter_top),
        .o_debt          (o_debt),
        .o_issue_valid   (o_issue_valid),
        .o_issue         (o_issue),
        .o_axi_awvalid   (o_axi_awvalid),
        .i_axi_awready   (i_axi_awready),
        .o_axi_awid      (o_axi_awid),
        .o_axi_awaddr    (o_axi_awaddr),
        .o_axi_awlen     (o_axi_awlen),
        .o_axi_awsize    (o_axi_awsize),
        .o_axi_awburst   (o_axi_awburst),
        .o_axi_awcache   (o_axi_awcache),
        .o_axi_awprot    (o_axi_awprot),
        .o_axi_awqos     (o_axi_awqos),
        .i_axi_bvalid    (i_axi_bvalid),
        .o_axi_bready    (o_axi_bready),
        .i_axi_bid       (i_axi_bid),
        .i_axi_bresp     (i_axi_bresp),
        .o_axi_arvalid   (o_axi_arvalid),
        .i_axi_arready   (i_axi_arready),
        .o_axi_arid      (o_axi_arid),
        .o_axi_araddr    (o_axi_araddr),
        .o_axi_arlen     (o_axi_arlen),
        .o_axi_arsize    (o_axi_arsize),
        .o_axi_arburst   (o_axi_arburst),
        .o_axi_arcache   (o_axi_arcache),
        .o_axi_arprot    (o_axi_arprot),
        .o_axi_arqos     (o_axi_arqos),
        .i_axi_rvalid    (i_axi_rvalid),
        .o_axi_rready    (o_axi_rready),
        .i_axi_rid       (i_axi_rid),
        .i_axi_rdata     (i_axi_rdata),
        .i_axi_rresp     (i_axi_rresp),
        .i_axi_rlast     (i_axi_rlast),
        .o_mem_valid     (o_mem_valid),
        .o_mem_id        (o_mem_id),
        .o_mem_beat      (o_mem_beat),
        .o_mem_data      (o_mem_data),
        .i_mem_ready     (i_mem_ready),
        .o_send_valid    (o_send_valid),
        .o_send          (o_send),
        .i_send_ready    (i_send_ready),
        .i_cfg           (i_cfg),
        .o_err           (o_err)
    );

    // Memory is not on the fabric in this build, so TXREQ stays idle and no
    // read data is expected on RXDAT.
    assign o_txreq_valid = 1'b0;
    assign o_txreq = '0;
    assign o_expect_mem_data = '0;
    assign o_w_ready = i_axi_wready;

    /* verilator lint_off UNUSEDSIGNAL */
    // The subordinate node ID, the fabric heads, the TXREQ ready and the sent
    // pulses mean nothing here.
    logic unused_mesh;
    assign unused_mesh = ^{i_sn_nid, i_txreq_ready, i_rxrsp_valid, i_rxrsp, i_rxdat_valid, i_rxdat,
                           i_sent_valid, i_sent};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // Write data leaves the data buffer as it is. The buffer's W queue is
  // never written in MESH, but its head is not reset, so the MESH build
  // drives zero as it does on every other unused port.
  localparam logic AXI_BUILD = (MEM_PORT == MEM_PORT_AXI);

  assign o_axi_wvalid = AXI_BUILD && i_w_valid;
  assign o_axi_wdata = AXI_BUILD ? i_w_data : '0;
  assign o_axi_wstrb = AXI_BUILD ? i_w_strb : '0;
  assign o_axi_wlast = AXI_BUILD && i_w_last;

endmodule

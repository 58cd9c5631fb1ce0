// Angler-HN home node slice
module ahn_top
  import ahn_pkg::*;
  import ahn_atomic_pkg::*;
#(
    parameter mem_port_e MEM_PORT = MEM_PORT_MESH
) (
    input logic i_clk,
    input logic i_rst_n,

    // Straps
    input node_t               i_home_nid,
    input logic  [SLICE_W-1:0] i_slice_id,
    input node_t               i_sn_nid,
    input node_t               i_rn_base,

    // RXREQ
    input  logic      i_rxreq_valid,
    input  req_flit_t i_rxreq_flit,
    output logic      o_rxreq_lcrdv,

    // RXRSP
    input  logic      i_rxrsp_valid,
    input  rsp_flit_t i_rxrsp_flit,
    output logic      o_rxrsp_lcrdv,

    // RXDAT
    input  logic      i_rxdat_valid,
    input  dat_flit_t i_rxdat_flit,
    output logic      o_rxdat_lcrdv,

    // TXREQ
    output logic      o_txreq_valid,
    output req_flit_t o_txreq_flit,
    input  logic      i_txreq_lcrdv,

    // TXRSP
    output logic      o_txrsp_valid,
    output rsp_flit_t o_txrsp_flit,
    input  logic      i_txrsp_lcrdv,

    // TXSNP
    output logic      o_txsnp_valid,
    output snp_flit_t o_txsnp_flit,
    input  logic      i_txsnp_lcrdv,

    // TXDAT
    output logic      o_txdat_valid,
    output dat_flit_t o_txdat_flit,
    input  logic      i_txdat_lcrdv,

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

    // APB4
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [          31:0] i_apb_pwdata,
    input  logic [           3:0] i_apb_pstrb,
    input  logic [           2:0] i_apb_pprot,
    output logic                  o_apb_pready,
    output logic [          31:0] o_apb_prdata,
    output logic                  o_apb_pslverr,

    // Error interrupt
    output logic o_irq
);

  // Reset distribution
  localparam int unsigned RESET_LINKS = 0;
  localparam int unsigned RESET_INGRESS = 1;
  localparam int unsigned RESET_FILTER = 2;
  localparam int unsigned RESET_TRACKER = 3;
  localparam int unsigned RESET_SNOOP = 4;
  localparam int unsigned RESET_DATA = 5;
  localparam int unsigned RESET_MEMPORT = 6;
  localparam int unsigned RESET_REGS = 7;
  localparam int unsigned NUM_RESET = 8;

  logic                          rst_n_in;
  logic          [NUM_RESET-1:0] unit_rst_n;

  // Link channels
  logic                          rxreq_head_valid;
  req_flit_t                     rxreq_head;
  logic                          rxreq_next_load;
  req_flit_t                     rxreq_next;
  logic                          rxreq_pop;
  logic                          rxrsp_valid;
  rsp_flit_t                     rxrsp;
  logic                          rxdat_valid;
  dat_flit_t                     rxdat;

  logic                          txreq_src_valid    [          1];
  req_flit_t                     txreq_src_flit     [          1];
  logic                          txreq_src_ready    [          1];
  logic                          txrsp_src_valid    [          2];
  rsp_flit_t                     txrsp_src_flit     [          2];
  logic                          txrsp_src_ready    [          2];
  logic                          txsnp_src_valid    [          1];
  snp_flit_t                     txsnp_src_flit     [          1];
  logic                          txsnp_src_ready    [          1];
  logic                          txdat_src_valid    [          1];
  dat_flit_t                     txdat_src_flit     [          1];
  logic                          txdat_src_ready    [          1];

  // Ingress
  logic                          alloc_valid;
  alloc_t                        alloc;
  logic                          ingress_rsp_valid;
  rsp_flit_t                     ingress_rsp;
  logic                          ingress_rsp_ready;
  ingress_stat_t                 ingress_stat;

  // Hazard and filter
  id_mask_t                      lookup_excl;
  logic                          update_valid;
  sf_req_t                       update;
  logic                          update_ready;
  logic                          sf_rsp_valid;
  sf_rsp_t                       sf_rsp;
  logic                          sf_init_done;
  sf_stat_t                      sf_stat;
  sf_ctrl_t                      sf_ctrl;
  logic                          found_valid;
  hazard_found_t                 found;

  // Tracker
  logic                          retire_valid;
  retire_t                       retire;
  logic                          tracker_rsp_valid;
  rsp_flit_t                     tracker_rsp;
  logic                          tracker_rsp_ready;

  // Snoop jobs
  logic                          trk_snp_job_valid;
  snp_job_t                      trk_snp_job;
  logic                          trk_snp_job_ready;
  logic                          binv_snp_job_valid;
  snp_job_t                      binv_snp_job;
  logic                          binv_snp_job_ready;
  logic                          snp_done_valid;
  snp_done_t                     snp_done;

  // Memory requests
  logic                          trk_mem_req_valid;
  mem_req_t                      trk_mem_req;
  logic                          trk_mem_req_ready;
  logic                          binv_mem_req_valid;
  mem_req_t                      binv_mem_req;
  logic                          binv_mem_req_ready;
  logic                          mem_done_valid;
  mem_done_t                     mem_done;
  logic                          mem_issue_valid;
  mem_req_t                      mem_issue;
  logic          [ NUM_PART-1:0] part_debt;
  logic          [NUM_REQ_ID-1:0][NUM_PART-1:0] waiter_part;
  logic          [NUM_REQ_ID-1:0][NUM_PART-1:0] waiter_top;

  // Data buffer
  logic                          db_send_valid      [ DB_CLIENTS];
  dat_send_t                     db_send            [ DB_CLIENTS];
  logic                          db_send_ready      [ DB_CLIENTS];
  logic                          db_sent_valid;
  dat_sent_t                     db_sent;
  logic                          db_clear_valid;
  id_t                           db_clear_id;
  id_mask_t                      expect_req_data;
  id_mask_t                      expect_snp_data;
  logic                          snp_beat_counted;
  id_mask_t                      expect_mem_data;
  logic                          db_mem_valid;
  id_t                           db_mem_id;
  logic                          db_mem_beat;
  data_t                         db_mem_data;
  logic                          db_mem_ready;
  logic                          db_w_valid;
  data_t                         db_w_data;
  be_t                           db_w_strb;
  logic                          db_w_last;
  logic                          db_w_ready;

  // Atomic path
  req_id_mask_t                  expect_operand;
  logic                          atomic_valid;
  atomic_issue_t                 atomic_issue;
  logic                          atomic_ready;
  logic                          atomic_done_valid;
  atomic_done_t                  atomic_done;

  // Registers, errors and monitors
  cfg_t                          cfg;
  err_event_t                    err                [NUM_ERR_SRC];
  flow_stat_t                    flow_stat;

  assign txrsp_src_valid[0] = ingress_rsp_valid;
  assign txrsp_src_flit[0]  = ingress_rsp;
  assign ingress_rsp_ready  = txrsp_src_ready[0];
  assign txrsp_src_valid[1] = tracker_rsp_valid;
  assign txrsp_src_flit[1]  = tracker_rsp;
  assign tracker_rsp_ready  = txrsp_src_ready[1];

  // Reset distribution
  // The reset input is registered once at the port and then once more for
  // every instance below, so that the input budget ends at a flop and each
  // copy can be placed and buffered near the unit it drives. The copies are
  // kept apart in synthesis (syn/keep.tcl). The logic leaves reset two cycles
  // after i_rst_n does.
  ahn_reset u_reset_in (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(rst_n_in)
  );

  for (genvar unit = 0; unit < NUM_RESET; unit++) begin : g_unit_reset
    ahn_reset u_reset (
        .i_clk  (i_clk),
        .i_rst_n(rst_n_in),
        .o_rst_n(unit_rst_n[unit])
    );
  end

  // Link layer
  ahn_link u_links (
      .i_clk                (i_clk),
      .i_rst_n              (unit_rst_n[RESET_LINKS]),
      .i_rxreq_credit_enable(sf_init_done),
      .i_rxreq_valid        (i_rxreq_valid),
      .i_rxreq_flit         (i_rxreq_flit),
      .o_rxreq_lcrdv        (o_rxreq_lcrdv),
      .o_rxreq_head_valid   (rxreq_head_valid),
      .o_rxreq_head         (rxreq_head),
      .o_rxreq_next_load    (rxreq_next_load),
      .o_rxreq_next         (rxreq_next),
      .i_rxreq_pop          (rxreq_pop),
      .i_rxrsp_valid        (i_rxrsp_valid),
      .i_rxrsp_flit         (i_rxrsp_flit),
      .o_rxrsp_lcrdv        (o_rxrsp_lcrdv),
      .o_rxrsp_valid        (rxrsp_valid),
      .o_rxrsp              (rxrsp),
      .i_rxdat_valid        (i_rxdat_valid),
      .i_rxdat_flit         (i_rxdat_flit),
      .o_rxdat_lcrdv        (o_rxdat_lcrdv),
      .o_rxdat_valid        (rxdat_valid),
      .o_rxdat              (rxdat),
      .i_txreq_src_valid    (txreq_src_valid),
      .i_txreq_src_flit     (txreq_src_flit),
      .o_txreq_src_ready    (txreq_src_ready),
      .o_txreq_valid        (o_txreq_valid),
      .o_txreq_flit         (o_txreq_flit),
      .i_txreq_lcrdv        (i_txreq_lcrdv),
      .i_txrsp_src_valid    (txrsp_src_valid),
      .i_txrsp_src_flit     (txrsp_src_flit),
      .o_txrsp_src_ready    (txrsp_src_ready),
      .o_txrsp_valid        (o_txrsp_valid),
      .o_txrsp_flit         (o_txrsp_flit),
      .i_txrsp_lcrdv        (i_txrsp_lcrdv),
      .i_txsnp_src_valid    (txsnp_src_valid),
      .i_txsnp_src_flit     (txsnp_src_flit),
      .o_txsnp_src_ready    (txsnp_src_ready),
      .o_txsnp_valid        (o_txsnp_valid),
      .o_txsnp_flit         (o_txsnp_flit),
      .i_txsnp_lcrdv        (i_txsnp_lcrdv),
      .i_txdat_src_valid    (txdat_src_valid),
      .i_txdat_src_flit     (txdat_src_flit),
      .o_txdat_src_ready    (txdat_src_ready),
      .o_txdat_valid        (o_txdat_valid),
      .o_txdat_flit         (o_txdat_flit),
      .i_txdat_lcrdv        (i_txdat_lcrdv)
  );

  // Ingress and admission
  ahn_ingress u_ingress (
      .i_clk           (i_clk),
      .i_rst_n         (unit_rst_n[RESET_INGRESS]),
      .i_home_nid      (i_home_nid),
      .i_slice_id      (i_slice_id),
      .i_rn_base       (i_rn_base),
      .i_req_valid     (rxreq_head_valid),
      .i_req           (rxreq_head),
      .i_req_next_load (rxreq_next_load),
      .i_req_next      (rxreq_next),
      .o_req_pop       (rxreq_pop),
      .o_alloc_valid   (alloc_valid),
      .o_alloc         (alloc),
      .i_retire_valid  (retire_valid),
      .i_retire        (retire),
      .o_rsp_valid     (ingress_rsp_valid),
      .o_rsp           (ingress_rsp),
      .i_rsp_ready     (ingress_rsp_ready),
      .o_dat_send_valid(db_send_valid[DB_CLIENT_INGRESS]),
      .o_dat_send      (db_send[DB_CLIENT_INGRESS]),
      .i_dat_send_ready(db_send_ready[DB_CLIENT_INGRESS]),
      .i_cfg           (cfg),
      .i_debt          (part_debt),
      .o_stat          (ingress_stat),
      .o_err           (err[ERR_SRC_INGRESS])
  );

  // Hazard chains, filter and back-invalidation
  ahn_filter_side u_filter_side (
      .i_clk           (i_clk),
      .i_rst_n         (unit_rst_n[RESET_FILTER]),
      .i_alloc_valid   (alloc_valid),
      .i_alloc         (alloc),
      .i_retire_valid  (retire_valid),
      .i_retire        (retire),
      .i_lookup_excl   (lookup_excl),
      .i_update_valid  (update_valid),
      .i_update        (update),
      .o_update_ready  (update_ready),
      .o_sf_rsp_valid  (sf_rsp_valid),
      .o_sf_rsp        (sf_rsp),
      .o_init_done     (sf_init_done),
      .o_stat          (sf_stat),
      .i_ctrl          (sf_ctrl),
      .o_err           (err[ERR_SRC_SF]),
      .o_snp_job_valid (binv_snp_job_valid),
      .o_snp_job       (binv_snp_job),
      .i_snp_job_ready (binv_snp_job_ready),
      .i_snp_done_valid(snp_done_valid),
      .i_snp_done      (snp_done),
      .o_mem_req_valid (binv_mem_req_valid),
      .o_mem_req       (binv_mem_req),
      .i_mem_req_ready (binv_mem_req_ready),
      .i_mem_done_valid(mem_done_valid),
      .i_mem_done      (mem_done),
      .o_db_clear_valid(db_clear_valid),
      .o_db_clear_id   (db_clear_id),
      .o_found_valid   (found_valid),
      .o_found         (found),
      .o_waiter_part   (waiter_part),
      .o_waiter_top    (waiter_top)
  );

  // Transaction tracker
  ahn_tracker #(
      .MEM_PORT(MEM_PORT)
  ) u_tracker (
      .i_clk            (i_clk),
      .i_rst_n          (unit_rst_n[RESET_TRACKER]),
      .i_home_nid       (i_home_nid),
      .i_rn_base        (i_rn_base),
      .i_alloc_valid    (alloc_valid),
      .i_alloc          (alloc),
      .i_sf_rsp_valid   (sf_rsp_valid),
      .i_sf_rsp         (sf_rsp),
      .o_update_valid   (update_valid),
      .o_update         (update),
      .i_update_ready   (update_ready),
      .o_retire_valid   (retire_valid),
      .o_retire         (retire),
      .o_snp_job_valid  (trk_snp_job_valid),
      .o_snp_job        (trk_snp_job),
      .i_snp_job_ready  (trk_snp_job_ready),
      .i_snp_done_valid (snp_done_valid),
      .i_snp_done       (snp_done),
      .o_mem_req_valid  (trk_mem_req_valid),
      .o_mem_req        (trk_mem_req),
      .i_mem_req_ready  (trk_mem_req_ready),
      .i_mem_done_valid (mem_done_valid),
      .i_mem_done       (mem_done),
      .o_dat_send_valid (db_send_valid[DB_CLIENT_TRACKER]),
      .o_dat_send       (db_send[DB_CLIENT_TRACKER]),
      .i_dat_send_ready (db_send_ready[DB_CLIENT_TRACKER]),
      .i_dat_sent_valid (db_sent_valid),
      .i_dat_sent       (db_sent),
      .o_rsp_valid      (tracker_rsp_valid),
      .o_rsp            (tracker_rsp),
      .i_rsp_ready      (tracker_rsp_ready),
      .i_rxrsp_port_valid(i_rxrsp_valid),
      .i_rxrsp_port     (i_rxrsp_flit),
      .i_rxrsp_valid    (rxrsp_valid),
      .i_rxrsp          (rxrsp),
      .i_rxdat_valid    (rxdat_valid),
      .i_rxdat          (rxdat),
      .o_expect_req_data(expect_req_data),
      .o_lookup_excl    (lookup_excl),
      .o_expect_operand (expect_operand),
      .o_atomic_valid   (atomic_valid),
      .o_atomic         (atomic_issue),
      .i_atomic_ready   (atomic_ready),
      .i_atomic_done_valid(atomic_done_valid),
      .i_atomic_done    (atomic_done),
      .o_err            (err[ERR_SRC_TRACKER]),
      .o_flow_stat      (flow_stat)
  );

  // Snoop engine
  ahn_snoop u_snoop (
      .i_clk             (i_clk),
      .i_rst_n           (unit_rst_n[RESET_SNOOP]),
      .i_home_nid        (i_home_nid),
      .i_rn_base         (i_rn_base),
      .i_trk_job_valid   (trk_snp_job_valid),
      .i_trk_job         (trk_snp_job),
      .o_trk_job_ready   (trk_snp_job_ready),
      .i_binv_job_valid  (binv_snp_job_valid),
      .i_binv_job        (binv_snp_job),
      .o_binv_job_ready  (binv_snp_job_ready),
      .o_done_valid      (snp_done_valid),
      .o_done            (snp_done),
      .o_snp_valid       (txsnp_src_valid[0]),
      .o_snp             (txsnp_src_flit[0]),
      .i_snp_ready       (txsnp_src_ready[0]),
      .i_rxrsp_valid     (rxrsp_valid),
      .i_rxrsp           (rxrsp),
      .i_rxdat_valid     (rxdat_valid),
      .i_rxdat           (rxdat),
      .o_expect_snp_data (expect_snp_data),
      .o_snp_beat_counted(snp_beat_counted),
      .o_err             (err[ERR_SRC_SNOOP])
  );

  // Data buffer and far atomics
  ahn_data_side #(
      .MEM_PORT(MEM_PORT)
  ) u_data_side (
      .i_clk              (i_clk),
      .i_rst_n            (unit_rst_n[RESET_DATA]),
      .i_home_nid         (i_home_nid),
      .i_sn_nid           (i_sn_nid),
      .i_alloc_valid      (alloc_valid),
      .i_alloc            (alloc),
      .i_binv_clear_valid (db_clear_valid),
      .i_binv_clear_id    (db_clear_id),
      .i_rxdat_valid      (rxdat_valid),
      .i_rxdat            (rxdat),
      .i_expect_req_data  (expect_req_data),
      .i_expect_snp_data  (expect_snp_data),
      .i_expect_mem_data  (expect_mem_data),
      .i_snp_beat_counted (snp_beat_counted),
      .i_expect_operand   (expect_operand),
      .i_mem_valid        (db_mem_valid),
      .i_mem_id           (db_mem_id),
      .i_mem_beat         (db_mem_beat),
      .i_mem_data         (db_mem_data),
      .o_mem_ready        (db_mem_ready),
      .i_send_valid       (db_send_valid),
      .i_send             (db_send),
      .o_send_ready       (db_send_ready),
      .o_sent_valid       (db_sent_valid),
      .o_sent             (db_sent),
      .o_dat_valid        (txdat_src_valid[0]),
      .o_dat              (txdat_src_flit[0]),
      .i_dat_ready        (txdat_src_ready[0]),
      .o_w_valid          (db_w_valid),
      .o_w_data           (db_w_data),
      .o_w_strb           (db_w_strb),
      .o_w_last           (db_w_last),
      .i_w_ready          (db_w_ready),
      .i_atomic_valid     (atomic_valid),
      .i_atomic           (atomic_issue),
      .o_atomic_ready     (atomic_ready),
      .o_atomic_done_valid(atomic_done_valid),
      .o_atomic_done      (atomic_done),
      .o_err              (err[ERR_SRC_DATABUF])
  );

  // Memory port of the build
  ahn_mem_side #(
      .MEM_PORT(MEM_PORT)
  ) u_memport (
      .i_clk            (i_clk),
      .i_rst_n          (unit_rst_n[RESET_MEMPORT]),
      .i_home_nid       (i_home_nid),
      .i_sn_nid         (i_sn_nid),
      .i_trk_req_valid  (trk_mem_req_valid),
      .i_trk_req        (trk_mem_req),
      .o_trk_req_ready  (trk_mem_req_ready),
      .i_binv_req_valid (binv_mem_req_valid),
      .i_binv_req       (binv_mem_req),
      .o_binv_req_ready (binv_mem_req_ready),
      .o_done_valid     (mem_done_valid),
      .o_done           (mem_done),
      .i_retire_valid   (retire_valid),
      .i_retire         (retire),
      .i_found_valid    (found_valid),
      .i_found          (found),
      .i_waiter_part    (waiter_part),
      .i_waiter_top     (waiter_top),
      .o_debt           (part_debt),
      .o_issue_valid    (mem_issue_valid),
      .o_issue          (mem_issue),
      .o_txreq_valid    (txreq_src_valid[0]),
      .o_txreq          (txreq_src_flit[0]),
      .i_txreq_ready    (txreq_src_ready[0]),
      .i_rxrsp_valid    (rxrsp_valid),
      .i_rxrsp          (rxrsp),
      .i_rxdat_valid    (rxdat_valid),
      .i_rxdat          (rxdat),
      .o_expect_mem_data(expect_mem_data),
      .o_send_valid     (db_send_valid[DB_CLIENT_MEMPORT]),
      .o_send           (db_send[DB_CLIENT_MEMPORT]),
      .i_send_ready     (db_send_ready[DB_CLIENT_MEMPORT]),
      .i_sent_valid     (db_sent_valid),
      .i_sent           (db_sent),
      .o_mem_valid      (db_mem_valid),
      .o_mem_id         (db_mem_id),
      .o_mem_beat       (db_mem_beat),
      .o_mem_data       (db_mem_data),
      .i_mem_ready      (db_mem_ready),
      .i_w_valid        (db_w_valid),
      .i_w_data         (db_w_data),
      .i_w_strb         (db_w_strb),
      .i_w_last         (db_w_last),
      .o_w_ready        (db_w_ready),
      .o_axi_awvalid    (o_axi_awvalid),
      .i_axi_awready    (i_axi_awready),
      .o_axi_awid       (o_axi_awid),
      .o_axi_awaddr     (o_axi_awaddr),
      .o_axi_awlen      (o_axi_awlen),
      .o_axi_awsize     (o_axi_awsize),
      .o_axi_awburst    (o_axi_awburst),
      .o_axi_awcache    (o_axi_awcache),
      .o_axi_awprot     (o_axi_awprot),
      .o_axi_awqos      (o_axi_awqos),
      .o_axi_wvalid     (o_axi_wvalid),
      .i_axi_wready     (i_axi_wready),
      .o_axi_wdata      (o_axi_wdata),
      .o_axi_wstrb      (o_axi_wstrb),
      .o_axi_wlast      (o_axi_wlast),
      .i_axi_bvalid     (i_axi_bvalid),
      .o_axi_bready     (o_axi_bready),
      .i_axi_bid        (i_axi_bid),
      .i_axi_bresp      (i_axi_bresp),
      .o_axi_arvalid    (o_axi_arvalid),
      .i_axi_arready    (i_axi_arready),
      .o_axi_arid       (o_axi_arid),
      .o_axi_araddr     (o_axi_araddr),
      .o_axi_arlen      (o_axi_arlen),
      .o_axi_arsize     (o_axi_arsize),
      .o_axi_arburst    (o_axi_arburst),
      .o_axi_arcache    (o_axi_arcache),
      .o_axi_arprot     (o_axi_arprot),
      .o_axi_arqos      (o_axi_arqos),
      .i_axi_rvalid     (i_axi_rvalid),
      .o_axi_rready     (o_axi_rready),
      .i_axi_rid        (i_axi_rid),
      .i_axi_rdata      (i_axi_rdata),
      .i_axi_rresp      (i_axi_rresp),
      .i_axi_rlast      (i_axi_rlast),
      .i_cfg            (cfg),
      .o_err            (err[ERR_SRC_MEMPORT])
  );

  // Registers, error log and partition monitors
  ahn_reg_side u_reg_side (
      .i_clk         (i_clk),
      .i_rst_n       (unit_rst_n[RESET_REGS]),
      .i_apb_psel    (i_apb_psel),
      .i_apb_penable (i_apb_penable),
      .i_apb_pwrite  (i_apb_pwrite),
      .i_apb_paddr   (i_apb_paddr),
      .i_apb_pwdata  (i_apb_pwdata),
      .i_apb_pstrb   (i_apb_pstrb),
      .i_apb_pprot   (i_apb_pprot),
      .o_apb_pready  (o_apb_pready),
      .o_apb_prdata  (o_apb_prdata),
      .o_apb_pslverr (o_apb_pslverr),
      .o_cfg         (cfg),
      .i_err         (err),
      .i_ingress_stat(ingress_stat),
      .i_sf_stat     (sf_stat),
      .i_flow_stat   (flow_stat),
      .o_sf_ctrl     (sf_ctrl),
      .i_alloc_valid (alloc_valid),
      .i_alloc       (alloc),
      .i_retire_valid(retire_valid),
      .i_retire      (retire),
      .i_issue_valid (mem_issue_valid),
      .i_issue       (mem_issue),
      .o_irq         (o_irq)
  );

`ifndef SYNTHESIS
  // Port protocol checks
  ahn_port_checks #(
      .MEM_PORT(MEM_PORT)
  ) u_port_checks (
      .*
  );

`endif

endmodule

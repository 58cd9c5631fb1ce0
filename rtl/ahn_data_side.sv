// Data buffer with the far-atomic path on its bank ports
module ahn_data_side
  import ahn_pkg::*;
  import ahn_atomic_pkg::*;
#(
    parameter mem_port_e MEM_PORT = MEM_PORT_MESH
) (
    input logic  i_clk,
    input logic  i_rst_n,
    input node_t i_home_nid,
    input node_t i_sn_nid,

    // Allocation and back-invalidation clears
    input logic   i_alloc_valid,
    input alloc_t i_alloc,
    input logic   i_binv_clear_valid,
    input id_t    i_binv_clear_id,

    // RXDAT head and the IDs that expect data
    input logic         i_rxdat_valid,
    input dat_flit_t    i_rxdat,
    input id_mask_t     i_expect_req_data,
    input id_mask_t     i_expect_snp_data,
    input id_mask_t     i_expect_mem_data,
    input logic         i_snp_beat_counted,
    input req_id_mask_t i_expect_operand,

    // Memory read data
    input  logic  i_mem_valid,
    input  id_t   i_mem_id,
    input  logic  i_mem_beat,
    input  data_t i_mem_data,
    output logic  o_mem_ready,

    // Send port
    input  logic      i_send_valid[DB_CLIENTS],
    input  dat_send_t i_send      [DB_CLIENTS],
    output logic      o_send_ready[DB_CLIENTS],
    output logic      o_sent_valid,
    output dat_sent_t o_sent,

    // TXDAT
    output logic      o_dat_valid,
    output dat_flit_t o_dat,
    input  logic      i_dat_ready,

    // AXI write data
    output logic  o_w_valid,
    output data_t o_w_data,
    output be_t   o_w_strb,
    output logic  o_w_last,
    input  logic  i_w_ready,

    // Atomics from the tracker
    input  logic          i_atomic_valid,
    input  atomic_issue_t i_atomic,
    output logic          o_atomic_ready,
    output logic          o_atomic_done_valid,
    output atomic_done_t  o_atomic_done,

    output err_event_t o_err
);

  // Bank ports of the atomic path
  logic  alu_read_valid;
  id_t   alu_read_id;
  logic  alu_read_beat;
  logic  alu_read_grant;
  data_t alu_read_data;
  logic  alu_write_valid;
  id_t   alu_write_id;
  logic  alu_write_beat;
  data_t alu_write_data;
  logic  alu_write_grant;
  id_t   old_id;
  logic  old_read;
  logic  old_beat;
  be_t   old_be;
  data_t old_data;

  // Data buffer
  ahn_databuf #(
      .MEM_PORT(MEM_PORT)
  ) u_databuf (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_home_nid        (i_home_nid),
      .i_sn_nid          (i_sn_nid),
      .i_alloc_valid     (i_alloc_valid),
      .i_alloc           (i_alloc),
      .i_binv_clear_valid(i_binv_clear_valid),
      .i_binv_clear_id   (i_binv_clear_id),
      .i_rxdat_valid     (i_rxdat_valid),
      .i_rxdat           (i_rxdat),
      .i_expect_req_data (i_expect_req_data),
      .i_expect_snp_data (i_expect_snp_data),
      .i_expect_mem_data (i_expect_mem_data),
      .i_snp_beat_counted(i_snp_beat_counted),
      .i_mem_valid       (i_mem_valid),
      .i_mem_id          (i_mem_id),
      .i_mem_beat        (i_mem_beat),
      .i_mem_data        (i_mem_data),
      .o_mem_ready       (o_mem_ready),
      .i_send_valid      (i_send_valid),
      .i_send            (i_send),
      .o_send_ready      (o_send_ready),
      .o_sent_valid      (o_sent_valid),
      .o_sent            (o_sent),
      .o_dat_valid       (o_dat_valid),
      .o_dat             (o_dat),
      .i_dat_ready       (i_dat_ready),
      .o_w_valid         (o_w_valid),
      .o_w_data          (o_w_data),
      .o_w_strb          (o_w_strb),
      .o_w_last          (o_w_last),
      .i_w_ready         (i_w_ready),
      .i_alu_read_valid  (alu_read_valid),
      .i_alu_read_id     (alu_read_id),
      .i_alu_read_beat   (alu_read_beat),
      .o_alu_read_grant  (alu_read_grant),
      .o_alu_read_data   (alu_read_data),
      .i_alu_write_valid (alu_write_valid),
      .i_alu_write_id    (alu_write_id),
      .i_alu_write_beat  (alu_write_beat),
      .i_alu_write_data  (alu_write_data),
      .o_alu_write_grant (alu_write_grant),
      .o_old_id          (old_id),
      .o_old_read        (old_read),
      .i_old_beat        (old_beat),
      .i_old_be          (old_be),
      .i_old_data        (old_data),
      .o_err             (o_err)
  );

  // Far atomics
  ahn_atomic_path u_atomic_path (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_alloc_valid   (i_alloc_valid),
      .i_alloc         (i_alloc),
      .i_rxdat_valid   (i_rxdat_valid),
      .i_rxdat         (i_rxdat),
      .i_expect_operand(i_expect_operand),
      .i_issue_valid   (i_atomic_valid),
      .i_issue         (i_atomic),
      .o_issue_ready   (o_atomic_ready),
      .o_read_valid    (alu_read_valid),
      .o_read_id       (alu_read_id),
      .o_read_beat     (alu_read_beat),
      .i_read_grant    (alu_read_grant),
      .i_read_data     (alu_read_data),
      .o_write_valid   (alu_write_valid),
      .o_write_id      (alu_write_id),
      .o_write_beat    (alu_write_beat),
      .o_write_data    (alu_write_data),
      .i_write_grant   (alu_write_grant),
      .o_done_valid    (o_atomic_done_valid),
      .o_done          (o_atomic_done),
      .i_send_id       (old_id),
      .o_send_beat     (old_beat),
      .o_send_be       (old_be),
      .i_old_read      (old_read),
      .o_old_data      (old_data)
  );

endmodule

// Data buffer
//
// Each ID owns one 64-byte line, kept as two 256-bit beats in two 1R1W banks
// (beat 0 and beat 1). The write side (ahn_databuf_merge) checks and merges
// every RXDAT beat and AXI R beat and keeps the byte masks, and the send side
// (ahn_databuf_send) reads lines out to TXDAT or AXI W. Here we share the bank
// ports among them and the atomic path.
module ahn_databuf
  import ahn_pkg::*;
#(
    parameter mem_port_e MEM_PORT = MEM_PORT_MESH
) (
    input logic  i_clk,
    input logic  i_rst_n,
    input node_t i_home_nid,
    input node_t i_sn_nid,

    // Line clears
    input logic   i_alloc_valid,
    input alloc_t i_alloc,
    input logic   i_binv_clear_valid,
    input id_t    i_binv_clear_id,

    // RXDAT head, taken every cycle
    input logic      i_rxdat_valid,
    input dat_flit_t i_rxdat,
    input id_mask_t  i_expect_req_data,
    input id_mask_t  i_expect_snp_data,
    input id_mask_t  i_expect_mem_data,
    input logic      i_snp_beat_counted,

    // Memory read beats, AXI build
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

    // Atomic path. A line beat read for the ALU and its result write share
    // the bank ports, and an atomic CompData reads the old value row. The
    // inputs default to idle where no atomic path is attached.
    input  logic  i_alu_read_valid = 1'b0,
    input  id_t   i_alu_read_id = '0,
    input  logic  i_alu_read_beat = 1'b0,
    output logic  o_alu_read_grant,
    output data_t o_alu_read_data,
    input  logic  i_alu_write_valid = 1'b0,
    input  id_t   i_alu_write_id = '0,
    input  logic  i_alu_write_beat = 1'b0,
    input  data_t i_alu_write_data = '0,
    output logic  o_alu_write_grant,
    output id_t   o_old_id,
    output logic  o_old_read,
    input  logic  i_old_beat = 1'b0,
    input  be_t   i_old_be = '0,
    input  data_t i_old_data = '0,

    output err_event_t o_err
);

  // The register-file macro is 128 words deep, IDs 96 to 127 are never used.
  localparam int unsigned RAM_DEPTH = 128;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);

  // Banks
  logic                    bank_re           [BEATS];
  id_t                     bank_raddr        [BEATS];
  data_t                   bank_rdata        [BEATS];
  logic                    bank_we           [BEATS];
  id_t                     bank_waddr        [BEATS];
  data_t                   bank_wdata        [BEATS];
  logic       [ BEATS-1:0] bank_busy;

  // Write side
  logic                    merge_stage_valid;
  id_t                     merge_stage_id;
  logic                    merge_stage_beat;
  logic                    merge_read;
  logic                    merge_write;
  id_t                     merge_write_id;
  logic                    merge_write_beat;
  data_t                   merge_write_data;
  data_t                   forward_data;
  line_mask_t [NUM_ID-1:0] req_mask;
  line_mask_t [NUM_ID-1:0] snp_mask;
  line_mask_t [NUM_ID-1:0] mem_mask;

  // Send side
  logic                    send_read;
  logic                    send_read_beat;
  id_t                     send_read_id;

  ahn_databuf_merge #(
      .MEM_PORT(MEM_PORT)
  ) u_merge (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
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
      .o_stage_valid     (merge_stage_valid),
      .o_stage_id        (merge_stage_id),
      .o_stage_beat      (merge_stage_beat),
      .o_read_valid      (merge_read),
      .i_read_data       (bank_rdata),
      .o_write_valid     (merge_write),
      .o_write_id        (merge_write_id),
      .o_write_beat      (merge_write_beat),
      .o_write_data      (merge_write_data),
      .o_forward_data    (forward_data),
      .o_req_mask        (req_mask),
      .o_snp_mask        (snp_mask),
      .o_mem_mask        (mem_mask),
      .o_err             (o_err)
  );

  // A beat in write stage 1 that reads the old word holds its bank's read
  // port, and an ALU line read comes next, so a send waits for both.
  always_comb begin
    for (int bank = 0; bank < BEATS; bank++) begin
      bank_busy[bank] = (merge_read && (merge_stage_beat == 1'(bank))) ||
          (o_alu_read_grant && (i_alu_read_beat == 1'(bank)));
    end
  end

  ahn_databuf_send #(
      .MEM_PORT(MEM_PORT)
  ) u_send (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_home_nid    (i_home_nid),
      .i_send_valid  (i_send_valid),
      .i_send        (i_send),
      .o_send_ready  (o_send_ready),
      .o_sent_valid  (o_sent_valid),
      .o_sent        (o_sent),
      .i_req_mask    (req_mask),
      .i_snp_mask    (snp_mask),
      .i_mem_mask    (mem_mask),
      .i_bank_busy   (bank_busy),
      .o_read_valid  (send_read),
      .o_read_beat   (send_read_beat),
      .o_read_id     (send_read_id),
      .i_read_data   (bank_rdata),
      .i_write_valid (merge_write),
      .i_write_id    (merge_write_id),
      .i_write_beat  (merge_write_beat),
      .i_forward_data(forward_data),
      .o_old_id      (o_old_id),
      .o_old_read    (o_old_read),
      .i_old_beat    (i_old_beat),
      .i_old_be      (i_old_be),
      .i_old_data    (i_old_data),
      .o_dat_valid   (o_dat_valid),
      .o_dat         (o_dat),
      .i_dat_ready   (i_dat_ready),
      .o_w_valid     (o_w_valid),
      .o_w_data      (o_w_data),
      .o_w_strb      (o_w_strb),
      .o_w_last      (o_w_last),
      .i_w_ready     (i_w_ready)
  );

  // Bank ports
  always_comb begin
    for (int bank = 0; bank < BEATS; bank++) begin
      if (merge_read && (merge_stage_beat == 1'(bank))) begin
        bank_re[bank] = 1'b1;
        bank_raddr[bank] = merge_stage_id;
      end else if (o_alu_read_grant && (i_alu_read_beat == 1'(bank))) begin
        bank_re[bank] = 1'b1;
        bank_raddr[bank] = i_alu_read_id;
      end else begin
        bank_re[bank] = send_read && (send_read_beat == 1'(bank));
        bank_raddr[bank] = send_read_id;
      end
      if (merge_write && (merge_write_beat == 1'(bank))) begin
        bank_we[bank] = 1'b1;
        bank_waddr[bank] = merge_write_id;
        bank_wdata[bank] = merge_write_data;
      end else begin
        bank_we[bank] = o_alu_write_grant && (i_alu_write_beat == 1'(bank));
        bank_waddr[bank] = i_alu_write_id;
        bank_wdata[bank] = i_alu_write_data;
      end
    end
  end

  // ALU ports. Merges of RXDAT beats cannot wait, so they keep both ports.
  logic alu_read_beat_r;

  assign o_alu_read_grant = i_alu_read_valid &&
                            !(merge_read && (merge_stage_beat == i_alu_read_beat));
  assign o_alu_write_grant = i_alu_write_valid &&
                             !(merge_write && (merge_write_beat == i_alu_write_beat));

  always_ff @(posedge i_clk) begin
    if (o_alu_read_grant) begin
      alu_read_beat_r <= i_alu_read_beat;
    end
  end

  assign o_alu_read_data = bank_rdata[alu_read_beat_r];

  for (genvar bank = 0; bank < BEATS; bank++) begin : g_bank
    ahn_ram_1r1w #(
        .WIDTH(DATA_W),
        .DEPTH(RAM_DEPTH),
        .MACRO(1'b1)
    ) u_ram (
        .i_clk  (i_clk),
        .i_re   (bank_re[bank]),
        .i_raddr(RAM_ADDR_W'(bank_raddr[bank])),
        .o_rdata(bank_rdata[bank]),
        .i_we   (bank_we[bank]),
        .i_waddr(RAM_ADDR_W'(bank_waddr[bank])),
        .i_wdata(bank_wdata[bank])
    );
  end

`ifndef SYNTHESIS
  // Every buffer byte of an atomic is in before its ALU runs, and its sends
  // follow the result, so an ALU write never meets another access to its word.
  a_alu_write_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_alu_write_grant |-> !(bank_re[i_alu_write_beat] &&
      (bank_raddr[i_alu_write_beat] == i_alu_write_id)) &&
      !(merge_stage_valid && (merge_stage_id == i_alu_write_id)));
  a_alu_read_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_alu_read_grant |-> !(merge_write && (merge_write_id == i_alu_read_id) &&
      (merge_write_beat == i_alu_read_beat)));
  a_alu_read_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alu_read_valid && !o_alu_read_grant |=> i_alu_read_valid && $stable(
      {i_alu_read_id, i_alu_read_beat}
  ));
  a_clear_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_valid && i_binv_clear_valid |-> (i_alloc.id != i_binv_clear_id));
`endif

endmodule

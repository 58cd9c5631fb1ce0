// Data buffer
//
// Each ID owns one 64-byte line, kept as two 256-bit beats in two 1R1W banks
// (beat 0 and beat 1). The write side (ahn_databuf_merge) checks and merges
// every RXDAT beat and AXI R beat and keeps the byte masks. Sends from three
// clients are read beat 0 then beat 1 and leave on TXDAT, or on AXI W for
// memory writes, in the order they were accepted.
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
  localparam int unsigned CLIENT_W = $clog2(DB_CLIENTS);
  localparam int unsigned JOB_DEPTH = 2;
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef logic [CLIENT_W-1:0] client_t;

  typedef struct packed {
    dat_send_t send;
    client_t   client;
  } job_t;

  typedef struct packed {
    dat_flit_t flit;
    id_t       id;
    client_t   client;
    logic      last;
  } out_entry_t;

  typedef struct packed {
    data_t data;
    be_t   strb;
    logic  last;
  } w_entry_t;

  // Banks
  logic                    bank_re           [BEATS];
  id_t                     bank_raddr        [BEATS];
  data_t                   bank_rdata        [BEATS];
  logic                    bank_we           [BEATS];
  id_t                     bank_waddr        [BEATS];
  data_t                   bank_wdata        [BEATS];

  // ------------------------------------------------------------------
  // Write side
  // ------------------------------------------------------------------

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

  // ------------------------------------------------------------------
  // Send arbitration
  // ------------------------------------------------------------------

  logic      [         DB_CLIENTS-1:0] client_valid;
  dat_send_t [         DB_CLIENTS-1:0] client_send;
  logic      [         DB_CLIENTS-1:0] client_grant;
  client_t                             client_pointer_r;
  client_t                             grant_client;
  logic                                job_push;
  job_t                                job_in;
  logic                                job_pop;
  job_t                                job_head;
  logic                                job_empty;
  logic                                job_full;
  logic      [$clog2(JOB_DEPTH+1)-1:0] job_count;

  always_comb begin
    for (int client = 0; client < DB_CLIENTS; client++) begin
      client_valid[client] = i_send_valid[client];
      client_send[client]  = i_send[client];
    end
  end

  // Round robin from the pointer
  always_comb begin
    logic [CLIENT_W:0] candidate;
    client_grant = '0;
    grant_client = '0;
    for (int offset = DB_CLIENTS - 1; offset >= 0; offset--) begin
      candidate = {1'b0, client_pointer_r} + (CLIENT_W + 1)'(offset);
      if (candidate >= (CLIENT_W + 1)'(DB_CLIENTS)) begin
        candidate = candidate - (CLIENT_W + 1)'(DB_CLIENTS);
      end
      if (client_valid[candidate[CLIENT_W-1:0]]) begin
        client_grant = '0;
        client_grant[candidate[CLIENT_W-1:0]] = 1'b1;
        grant_client = candidate[CLIENT_W-1:0];
      end
    end
  end

  assign job_push = (client_grant != '0) && !job_full;

  always_comb begin
    for (int client = 0; client < DB_CLIENTS; client++) begin
      o_send_ready[client] = client_grant[client] && !job_full;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      client_pointer_r <= '0;
    end else if (job_push) begin
      client_pointer_r <= (grant_client == client_t'(DB_CLIENTS - 1)) ? '0 : grant_client + 1'b1;
    end
  end

  assign job_in.send   = client_send[grant_client];
  assign job_in.client = grant_client;

  ahn_fifo #(
      .WIDTH($bits(job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (job_push),
      .i_data (job_in),
      .i_pop  (job_pop),
      .o_data (job_head),
      .o_empty(job_empty),
      .o_full (job_full),
      .o_count(job_count)
  );

  // ------------------------------------------------------------------
  // Send stage 1: read issue
  // ------------------------------------------------------------------

  logic                         issue_beat_r;
  logic                         issue_bank_free;
  logic                         issue_room;
  logic                         issue;
  be_t                          issue_be;
  line_mask_t                   issue_line_be;
  logic       [OUT_COUNT_W-1:0] out_count;

  logic                         issue_to_w;
  logic                         issue_atomic;
  logic                         issue_no_bank;
  logic                         issue_old;
  logic                         s2_old_r;
  logic       [OUT_COUNT_W-1:0] w_count;
  logic                         s2_valid_r;
  logic                         s2_to_w_r;
  job_t                         s2_job_r;
  logic                         s2_beat_r;
  be_t                          s2_be_r;
  logic                         s2_forward_r;

  // A beat in write stage 1 that reads the old word holds its bank's read
  // port, and an ALU line read comes next.
  assign issue_bank_free = !(merge_read && (merge_stage_beat == issue_beat_r)) &&
                           !(o_alu_read_grant && (i_alu_read_beat == issue_beat_r));
  // Memory writes of the AXI build leave on W, through a queue of their own
  assign issue_to_w = (MEM_PORT == MEM_PORT_AXI) && (job_head.client == client_t'(DB_CLIENT_MEMPORT)) &&
                      (job_head.send.opcode == DAT_NON_COPY_BACK_WR_DATA);
  assign issue_room = issue_to_w ?
      ((32'(w_count) + 32'(s2_valid_r && s2_to_w_r)) < OUT_DEPTH) :
      ((32'(out_count) + 32'(s2_valid_r && !s2_to_w_r)) < OUT_DEPTH);
  // An atomic CompData reads no bank, only the old value row for the target beat
  assign issue_atomic = (job_head.send.be_sel == DAT_BE_ATOMIC);
  assign issue_no_bank = job_head.send.zero_data || issue_atomic;
  assign issue = !job_empty && issue_room && (issue_no_bank || issue_bank_free);
  assign job_pop = issue && issue_beat_r;

  // Byte enables
  always_comb begin
    unique case (job_head.send.be_sel)
      DAT_BE_WRITTEN:
      issue_line_be = req_mask[job_head.send.id] | snp_mask[job_head.send.id] |
          mem_mask[job_head.send.id];
      DAT_BE_NO_MEMORY: issue_line_be = req_mask[job_head.send.id] | snp_mask[job_head.send.id];
      default: issue_line_be = '1;
    endcase
  end

  assign issue_old = issue_atomic && (issue_beat_r == i_old_beat);
  assign issue_be = issue_atomic ? (issue_old ? i_old_be : '0) :
                                   issue_line_be[issue_beat_r*BE_W+:BE_W];
  assign o_old_id = job_head.send.id;
  assign o_old_read = issue && issue_old;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_beat_r <= 1'b0;
      s2_valid_r   <= 1'b0;
    end else begin
      if (issue) begin
        issue_beat_r <= !issue_beat_r;
      end
      s2_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      s2_to_w_r <= issue_to_w;
      s2_old_r <= issue_old;
      s2_job_r <= job_head;
      s2_beat_r <= issue_beat_r;
      s2_be_r <= issue_be;
      s2_forward_r <= merge_write && (merge_write_id == job_head.send.id) &&
                      (merge_write_beat == issue_beat_r);
    end
  end

  // ------------------------------------------------------------------
  // Bank ports
  // ------------------------------------------------------------------

  always_comb begin
    for (int bank = 0; bank < BEATS; bank++) begin
      if (merge_read && (merge_stage_beat == 1'(bank))) begin
        bank_re[bank] = 1'b1;
        bank_raddr[bank] = merge_stage_id;
      end else if (o_alu_read_grant && (i_alu_read_beat == 1'(bank))) begin
        bank_re[bank] = 1'b1;
        bank_raddr[bank] = i_alu_read_id;
      end else begin
        bank_re[bank] = issue && !issue_no_bank && (issue_beat_r == 1'(bank));
        bank_raddr[bank] = job_head.send.id;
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
        .i_raddr(bank_raddr[bank]),
        .o_rdata(bank_rdata[bank]),
        .i_we   (bank_we[bank]),
        .i_waddr(bank_waddr[bank]),
        .i_wdata(bank_wdata[bank])
    );
  end

  // ------------------------------------------------------------------
  // Send stage 2: flit
  // ------------------------------------------------------------------

  out_entry_t out_in;
  out_entry_t out_head;
  logic       out_empty;
  logic       out_full;
  logic       out_pop;
  data_t      s2_data;

  always_comb begin
    if (s2_old_r) begin
      s2_data = i_old_data;
    end else if (s2_job_r.send.zero_data || (s2_job_r.send.be_sel == DAT_BE_ATOMIC)) begin
      s2_data = '0;
    end else if (s2_forward_r) begin
      s2_data = forward_data;
    end else begin
      s2_data = bank_rdata[s2_beat_r];
    end
  end

  always_comb begin
    out_in.flit.qos = s2_job_r.send.qos;
    out_in.flit.tgt_id = s2_job_r.send.tgt_id;
    out_in.flit.src_id = i_home_nid;
    out_in.flit.txn_id = s2_job_r.send.txn_id;
    out_in.flit.home_nid = i_home_nid;
    out_in.flit.opcode = s2_job_r.send.opcode;
    out_in.flit.resp_err = s2_job_r.send.resp_err;
    out_in.flit.resp = s2_job_r.send.resp;
    out_in.flit.fwd_state = RESP_I;
    out_in.flit.dbid = s2_job_r.send.dbid;
    out_in.flit.data_id = dataid_t'(s2_beat_r);
    out_in.flit.be = s2_be_r;
    out_in.flit.data = s2_data;
    out_in.id = s2_job_r.send.id;
    out_in.client = s2_job_r.client;
    out_in.last = s2_beat_r;
  end

  ahn_fifo #(
      .WIDTH($bits(out_entry_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (s2_valid_r && !s2_to_w_r),
      .i_data (out_in),
      .i_pop  (out_pop),
      .o_data (out_head),
      .o_empty(out_empty),
      .o_full (out_full),
      .o_count(out_count)
  );

  // AXI write data
  w_entry_t w_in;
  w_entry_t w_head;
  logic     w_empty;
  logic     w_full;

  assign w_in.data = s2_data;
  assign w_in.strb = s2_be_r;
  assign w_in.last = s2_beat_r;

  ahn_fifo #(
      .WIDTH($bits(w_entry_t)),
      .DEPTH(OUT_DEPTH)
  ) u_w_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (s2_valid_r && s2_to_w_r),
      .i_data (w_in),
      .i_pop  (o_w_valid && i_w_ready),
      .o_data (w_head),
      .o_empty(w_empty),
      .o_full (w_full),
      .o_count(w_count)
  );

  assign o_w_valid = !w_empty && i_rst_n;
  assign o_w_data = w_head.data;
  assign o_w_strb = w_head.strb;
  assign o_w_last = w_head.last;

  assign o_dat_valid = !out_empty;
  assign o_dat = out_head.flit;
  assign out_pop = o_dat_valid && i_dat_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sent_valid <= 1'b0;
    end else begin
      o_sent_valid <= out_pop && out_head.last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_pop && out_head.last) begin
      o_sent.id <= out_head.id;
      o_sent.client <= out_head.client;
    end
  end

`ifndef SYNTHESIS
  for (genvar client = 0; client < DB_CLIENTS; client++) begin : g_client_assert
    a_send_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      client_valid[client] && !o_send_ready[client] |=>
        client_valid[client] && $stable(
        client_send[client]
    ));
    a_send_id_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      client_valid[client] |-> (client_send[client].id < id_t'(NUM_ID)));
    a_send_be_sel_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      client_valid[client] |-> (client_send[client].be_sel inside {DAT_BE_ALL, DAT_BE_WRITTEN,
                                                                    DAT_BE_NO_MEMORY,
                                                                    DAT_BE_ATOMIC}));
  end

  a_job_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(job_count) <= JOB_DEPTH);
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(client_grant));
  a_dat_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dat_valid && !i_dat_ready |=> o_dat_valid && $stable(
      o_dat
  ));
  a_out_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r && !s2_to_w_r |-> !out_full || out_pop);
  a_w_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r && s2_to_w_r |-> !w_full || (o_w_valid && i_w_ready));
  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_w_valid && !i_w_ready |=> o_w_valid && $stable(
      {o_w_data, o_w_strb, o_w_last}
  ));
  a_read_port_shared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && !issue_no_bank |-> !(merge_read && (merge_stage_beat == issue_beat_r)) &&
      !(o_alu_read_grant && (i_alu_read_beat == issue_beat_r)));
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

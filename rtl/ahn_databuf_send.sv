// Send path of the data buffer. Sends from the clients are taken round robin
// into a short job queue, and each job reads its line beat 0 then beat 1 from
// the banks. The flits leave on TXDAT, or on AXI W for memory writes of the
// AXI build, in the order the jobs were accepted.
module ahn_databuf_send
  import ahn_pkg::*;
#(
    parameter mem_port_e MEM_PORT = MEM_PORT_MESH
) (
    input logic  i_clk,
    input logic  i_rst_n,
    input node_t i_home_nid,

    // Clients
    input  logic      i_send_valid[DB_CLIENTS],
    input  dat_send_t i_send      [DB_CLIENTS],
    output logic      o_send_ready[DB_CLIENTS],
    output logic      o_sent_valid,
    output dat_sent_t o_sent,

    // Line masks
    input line_mask_t [NUM_ID-1:0] i_req_mask,
    input line_mask_t [NUM_ID-1:0] i_snp_mask,
    input line_mask_t [NUM_ID-1:0] i_mem_mask,

    // Bank read, granted when the bank of the beat is not busy
    input  logic  [BEATS-1:0] i_bank_busy,
    output logic              o_read_valid,
    output logic              o_read_beat,
    output id_t               o_read_id,
    input  data_t             i_read_data [BEATS],

    // Merge write of the same cycle, and the word it wrote last
    input logic  i_write_valid,
    input id_t   i_write_id,
    input logic  i_write_beat,
    input data_t i_forward_data,

    // Old value row of an atomic
    output id_t   o_old_id,
    output logic  o_old_read,
    input  logic  i_old_beat,
    input  be_t   i_old_be,
    input  data_t i_old_data,

    // TXDAT
    output logic      o_dat_valid,
    output dat_flit_t o_dat,
    input  logic      i_dat_ready,

    // AXI write data
    output logic  o_w_valid,
    output data_t o_w_data,
    output be_t   o_w_strb,
    output logic  o_w_last,
    input  logic  i_w_ready
);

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

  // Client pick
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

  // Stage 1: read issue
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
  assign issue_bank_free = !i_bank_busy[issue_beat_r];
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
      issue_line_be = i_req_mask[job_head.send.id] | i_snp_mask[job_head.send.id] |
          i_mem_mask[job_head.send.id];
      DAT_BE_NO_MEMORY: issue_line_be = i_req_mask[job_head.send.id] | i_snp_mask[job_head.send.id];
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
      s2_forward_r <= i_write_valid && (i_write_id == job_head.send.id) &&
                      (i_write_beat == issue_beat_r);
    end
  end

  // Bank read
  assign o_read_valid = issue && !issue_no_bank;
  assign o_read_beat = issue_beat_r;
  assign o_read_id = job_head.send.id;

  // Stage 2: flit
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
      s2_data = i_forward_data;
    end else begin
      s2_data = i_read_data[s2_beat_r];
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
      client_valid[client] |-> (32'(client_send[client].id) < NUM_ID));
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
  a_read_port_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_read_valid |-> !i_bank_busy[o_read_beat]);
`endif

endmodule

// Tracker issue stage. One scheduler per output picks an entry whose to-do
// bit is set, and the picked entry's request, view and action are formatted
// into a TXRSP flit, a buffer send, a snoop job, a memory request or a filter
// update. An entry's to-do bit is cleared by the taken mask of its output.
// The memory request leaves from a register, which a lookup result can also
// load directly while no entry waits for it.
module ahn_trk_issue
  import ahn_pkg::*;
  import ahn_trk_pkg::*;
#(
    parameter int unsigned ENTRIES = TRK_ENTRIES
) (
    input logic i_clk,
    input logic i_rst_n,

    input node_t i_home_nid,

    input trk_todo_t   [ENTRIES-1:0] i_todo,
    input trk_req_t    [ENTRIES-1:0] i_req,
    input trk_view_t   [ENTRIES-1:0] i_view,
    input trk_action_t [ENTRIES-1:0] i_action,

    output logic [ENTRIES-1:0] o_rsp_taken,
    output logic [ENTRIES-1:0] o_dat_taken,
    output logic [ENTRIES-1:0] o_snp_taken,
    output logic [ENTRIES-1:0] o_mem_taken,
    output logic [ENTRIES-1:0] o_upd_taken,

    output logic      o_rsp_valid,
    output rsp_flit_t o_rsp,
    input  logic      i_rsp_ready,

    output logic      o_dat_send_valid,
    output dat_send_t o_dat_send,
    input  logic      i_dat_send_ready,

    output logic     o_snp_job_valid,
    output snp_job_t o_snp_job,
    input  logic     i_snp_job_ready,

    output logic     o_mem_req_valid,
    output mem_req_t o_mem_req,
    input  logic     i_mem_req_ready,

    // Memory request of a lookup result's first step, and whether it may skip
    // the to-do bit
    input  logic     i_first_mem,
    input  id_t      i_first_id,
    input  trk_req_t i_first_req,
    input  mem_op_e  i_first_op,
    input  resp_e    i_first_resp,
    output logic     o_mem_bypass_open,

    output logic    o_update_valid,
    output sf_req_t o_update,
    input  logic    i_update_ready
);

  logic [ENTRIES-1:0] rsp_request;
  logic [ENTRIES-1:0] dat_request;
  logic [ENTRIES-1:0] snp_request;
  logic [ENTRIES-1:0] mem_request;
  logic [ENTRIES-1:0] upd_request;
  logic [ENTRIES-1:0] rsp_grant;
  logic [ENTRIES-1:0] dat_grant;
  logic [ENTRIES-1:0] snp_grant;
  logic [ENTRIES-1:0] mem_grant;
  logic [ENTRIES-1:0] upd_grant;
  id_t rsp_index;
  id_t dat_index;
  id_t snp_index;
  id_t mem_index;
  id_t upd_index;
  logic rsp_accept;
  logic dat_accept;
  logic snp_accept;
  logic mem_accept;
  logic upd_accept;
  logic mem_pick_valid;
  logic mem_free;
  logic mem_bypass;

  // Picked entries
  trk_req_t rsp_req;
  trk_action_t rsp_action;
  trk_req_t dat_req;
  trk_action_t dat_action;
  trk_req_t snp_req;
  trk_view_t snp_view;
  trk_action_t snp_action;
  trk_req_t mem_req;
  trk_action_t mem_action;
  trk_req_t upd_req;
  trk_view_t upd_view;

  // DMT reads return to the requester, home reads to this ID
  /* verilator lint_off UNUSEDSIGNAL */  // a memory request takes few fields of the entry request
  function automatic mem_req_t format_mem_req(input trk_req_t req, input mem_op_e op,
                                              input resp_e resp, input id_t id,
                                              input node_t home_nid);
    format_mem_req = '0;
    format_mem_req.id = id;
    format_mem_req.op = op;
    format_mem_req.line = req.line;
    format_mem_req.part_id = req.part_id;
    format_mem_req.qos = req.qos;
    format_mem_req.return_resp = resp;
    if (op == MEM_READ_DMT) begin
      format_mem_req.return_nid = req.src_id;
      format_mem_req.return_txn_id = req.txn_id;
    end else begin
      format_mem_req.return_nid = home_nid;
      format_mem_req.return_txn_id = txn_t'(id);
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Requests per output
  always_comb begin
    for (int n = 0; n < ENTRIES; n++) begin
      rsp_request[n] = i_todo[n].rsp;
      dat_request[n] = i_todo[n].dat;
      snp_request[n] = i_todo[n].snp;
      mem_request[n] = i_todo[n].mem;
      upd_request[n] = i_todo[n].upd;
    end
  end

  // Schedulers
  assign rsp_accept = o_rsp_valid && i_rsp_ready;
  assign dat_accept = o_dat_send_valid && i_dat_send_ready;
  assign snp_accept = o_snp_job_valid && i_snp_job_ready;
  assign mem_accept = mem_pick_valid && mem_free;
  assign upd_accept = o_update_valid && i_update_ready;

  ahn_trk_sched #(
      .WIDTH(ENTRIES),
      .GROUP(TRK_GROUP)
  ) u_rsp_sched (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(rsp_request),
      .i_accept (rsp_accept),
      .o_valid  (o_rsp_valid),
      .o_grant  (rsp_grant),
      .o_index  (rsp_index)
  );

  ahn_trk_sched #(
      .WIDTH(ENTRIES),
      .GROUP(TRK_GROUP)
  ) u_dat_sched (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(dat_request),
      .i_accept (dat_accept),
      .o_valid  (o_dat_send_valid),
      .o_grant  (dat_grant),
      .o_index  (dat_index)
  );

  ahn_trk_sched #(
      .WIDTH(ENTRIES),
      .GROUP(TRK_GROUP)
  ) u_snp_sched (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(snp_request),
      .i_accept (snp_accept),
      .o_valid  (o_snp_job_valid),
      .o_grant  (snp_grant),
      .o_index  (snp_index)
  );

  ahn_trk_sched #(
      .WIDTH(ENTRIES),
      .GROUP(TRK_GROUP)
  ) u_mem_sched (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(mem_request),
      .i_accept (mem_accept),
      .o_valid  (mem_pick_valid),
      .o_grant  (mem_grant),
      .o_index  (mem_index)
  );

  ahn_trk_sched #(
      .WIDTH(ENTRIES),
      .GROUP(TRK_GROUP)
  ) u_upd_sched (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(upd_request),
      .i_accept (upd_accept),
      .o_valid  (o_update_valid),
      .o_grant  (upd_grant),
      .o_index  (upd_index)
  );

  assign o_rsp_taken = rsp_accept ? rsp_grant : '0;
  assign o_dat_taken = dat_accept ? dat_grant : '0;
  assign o_snp_taken = snp_accept ? snp_grant : '0;
  assign o_mem_taken = mem_accept ? mem_grant : '0;
  assign o_upd_taken = upd_accept ? upd_grant : '0;

  // Picked entry contents
  always_comb begin
    rsp_req = '0;
    rsp_action = '0;
    dat_req = '0;
    dat_action = '0;
    snp_req = '0;
    snp_view = '0;
    snp_action = '0;
    mem_req = '0;
    mem_action = '0;
    upd_req = '0;
    upd_view = '0;
    for (int n = 0; n < ENTRIES; n++) begin
      if (rsp_grant[n]) begin
        rsp_req = rsp_req | i_req[n];
        rsp_action = rsp_action | i_action[n];
      end
      if (dat_grant[n]) begin
        dat_req = dat_req | i_req[n];
        dat_action = dat_action | i_action[n];
      end
      if (snp_grant[n]) begin
        snp_req = snp_req | i_req[n];
        snp_view = snp_view | i_view[n];
        snp_action = snp_action | i_action[n];
      end
      if (mem_grant[n]) begin
        mem_req = mem_req | i_req[n];
        mem_action = mem_action | i_action[n];
      end
      if (upd_grant[n]) begin
        upd_req  = upd_req | i_req[n];
        upd_view = upd_view | i_view[n];
      end
    end
    dat_req = stash_route(dat_req, dat_index);
    snp_req = stash_route(snp_req, snp_index);
    mem_req = stash_route(mem_req, mem_index);
  end

  // TXRSP
  always_comb begin
    o_rsp = '0;
    o_rsp.qos = rsp_req.qos;
    o_rsp.tgt_id = rsp_req.src_id;
    o_rsp.src_id = i_home_nid;
    o_rsp.txn_id = rsp_req.txn_id;
    o_rsp.opcode = rsp_action.rsp_opcode;
    o_rsp.resp_err = rsp_action.rsp_err;
    o_rsp.resp = rsp_action.rsp_resp;
    o_rsp.dbid = txn_t'(rsp_index);
  end

  // CompData from the buffer line
  always_comb begin
    o_dat_send = '0;
    o_dat_send.id = dat_index;
    o_dat_send.tgt_id = dat_req.src_id;
    o_dat_send.txn_id = dat_req.txn_id;
    o_dat_send.opcode = DAT_COMP_DATA;
    o_dat_send.resp = dat_action.dat_resp;
    o_dat_send.resp_err = dat_action.dat_err;
    o_dat_send.dbid = txn_t'(dat_index);
    o_dat_send.qos = dat_req.qos;
    if (req_kind(dat_req.opcode) == KIND_ATOMIC) begin
      o_dat_send.be_sel = DAT_BE_ATOMIC;
    end
  end

  // Snoop job. A forwarding snoop and a CleanShared snoop go to the recorded
  // owner alone, and the other snoops go to every possible holder except the
  // requester, who is snooped only by its own atomic with SnoopMe and by the
  // follow-up after a lost dirty line.
  always_comb begin
    o_snp_job = '0;
    o_snp_job.id = snp_index;
    o_snp_job.line = snp_req.line;
    o_snp_job.opcode = snp_action.snp_opcode;
    o_snp_job.qos = snp_req.qos;
    o_snp_job.fwd_nid = snp_req.src_id;
    o_snp_job.fwd_txn_id = snp_req.txn_id;
    if (snp_action.snp_fwd) begin
      o_snp_job.targets = rn_bit(snp_view.owner);
      o_snp_job.fwd_valid = 1'b1;
      o_snp_job.fwd_rn = snp_view.owner;
      o_snp_job.fwd_opcode = snp_action.snp_opcode;
    end else if (snp_view.broadcast) begin
      o_snp_job.targets = ~rn_bit(snp_req.rn) | (snp_req.snoop_me ? rn_bit(snp_req.rn) : '0);
      o_snp_job.ret_to_src = snoop_ret_to_src(snp_action.snp_opcode);
    end else if (snp_action.snp_opcode == SNP_CLEAN_SHARED) begin
      o_snp_job.targets = rn_bit(snp_view.owner);
    end else begin
      o_snp_job.targets = (snp_view.presence & ~rn_bit(snp_req.rn)) |
          (snp_req.snoop_me ? rn_bit(snp_req.rn) : '0);
    end
    o_snp_job = stash_job(o_snp_job, snp_req, snp_view, snp_action);
    if (snp_action.snp_purge) begin
      o_snp_job.targets = purge_targets(snp_req, snp_view, snp_action);
    end
  end

  // Memory request
  // The register is free when empty or taken this cycle. A waiting entry goes
  // first, and only when none waits may the lookup result of this cycle load
  // it, which keeps a filter-missing read inside its latency budget. The
  // bypass condition comes from flops and the port's early ready, so the late
  // first step reaches the valid flop alone. The pick and the lookup fill
  // registers of their own and a flop selects one at the output, because a
  // select in front of one register was folded into the pick's 88-way OR,
  // with the first step, which comes last, at its far end.
  logic     mem_valid_r;
  logic     mem_from_pick_r;
  mem_req_t mem_pick_r;
  mem_req_t mem_first_r;
  trk_req_t first_req;

  assign mem_free = !mem_valid_r || i_mem_req_ready;
  assign o_mem_bypass_open = !mem_pick_valid && mem_free;
  assign mem_bypass = o_mem_bypass_open && i_first_mem;
  assign first_req = stash_route(i_first_req, i_first_id);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mem_valid_r <= 1'b0;
      mem_from_pick_r <= 1'b0;
    end else if (mem_free) begin
      mem_valid_r <= mem_pick_valid || mem_bypass;
      mem_from_pick_r <= mem_pick_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (mem_free && mem_pick_valid) begin
      mem_pick_r <=
          format_mem_req(mem_req, mem_action.mem_op, mem_action.mem_resp, mem_index, i_home_nid);
    end
    if (o_mem_bypass_open) begin
      mem_first_r <= format_mem_req(first_req, i_first_op, i_first_resp, i_first_id, i_home_nid);
    end
  end

  assign o_mem_req_valid = mem_valid_r;
  assign o_mem_req = mem_from_pick_r ? mem_pick_r : mem_first_r;

  // Filter update
  always_comb begin
    o_update.op = SF_OP_UPDATE;
    o_update.id = upd_index;
    o_update.line = upd_req.line;
    o_update.opcode = upd_req.opcode;
    o_update.rn = upd_req.rn;
    o_update.part_id = upd_req.part_id;
    o_update.below_min = upd_req.below_min;
    o_update.upd_state = upd_view.state;
    o_update.upd_owner = upd_view.owner;
    o_update.upd_presence = upd_view.presence;
    o_update.excl = 1'b0;
    o_update.stash = 1'b0;
    o_update.upd_record = upd_view.broadcast;
  end

`ifndef SYNTHESIS
  a_grants_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      rsp_grant
  ) && $onehot0(
      dat_grant
  ) && $onehot0(
      snp_grant
  ) && $onehot0(
      mem_grant
  ) && $onehot0(
      upd_grant
  ));
  a_snp_targets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_snp_job_valid |-> (o_snp_job.targets != '0));
  a_purge_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_snp_job_valid && snp_action.snp_purge) |-> ((o_snp_job.opcode == SNP_CLEAN_INVALID) &&
      !o_snp_job.fwd_valid && !o_snp_job.stash_valid && !o_snp_job.ret_to_src &&
      purge_class(snp_req.opcode == REQ_STASH_ONCE_SHARED ? REQ_READ_SHARED : snp_req.opcode)));

  // Handshakes hold until taken
  a_rsp_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rsp_valid && !i_rsp_ready) |=> (o_rsp_valid && $stable(
      o_rsp
  )));
  a_dat_send_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_dat_send_valid && !i_dat_send_ready) |=> (o_dat_send_valid && $stable(
      o_dat_send
  )));
  a_snp_job_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_snp_job_valid && !i_snp_job_ready) |=> (o_snp_job_valid && $stable(
      o_snp_job
  )));
  a_mem_bypass_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mem_bypass |-> !mem_accept);
  a_mem_bypass_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mem_bypass |-> !i_todo[i_first_id].mem);
  a_mem_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_mem_req_valid && !i_mem_req_ready) |=> (o_mem_req_valid && $stable(
      o_mem_req
  )));
  a_update_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_update_valid && !i_update_ready) |=> (o_update_valid && $stable(
      o_update
  )));

  // An O or U entry records its owner among the holders
  a_update_owner_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_update_valid && ((o_update.upd_state == SF_O) || (o_update.upd_state == SF_U))) |->
      o_update.upd_presence[o_update.upd_owner]);
`endif

endmodule

// Transaction tracker. Each request ID owns an entry that is created at
// admission, starts its flow when its lookup result arrives, and retires once
// nothing more is owed on the ID. The rules that turn results into work are
// computed once here for the lookup and the snoop summary, and per entry for
// later steps. Schedulers then pick one entry per output per cycle.
module ahn_tracker
  import ahn_pkg::*;
  import ahn_trk_pkg::*;
  import ahn_atomic_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input node_t i_home_nid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Requester node IDs arrive with every request, so the strap is not needed.
    input node_t i_rn_base,
    /* verilator lint_on UNUSEDSIGNAL */

    /* verilator lint_off UNUSEDSIGNAL */
    // Size and the line offset are kept by the atomic path, and the stash
    // target arrives checked in stash_valid and stash_rn.
    input logic   i_alloc_valid,
    input alloc_t i_alloc,
    /* verilator lint_on UNUSEDSIGNAL */

    /* verilator lint_off UNUSEDSIGNAL */
    // A dropped update needs no action, so the flag is not read.
    input logic    i_sf_rsp_valid,
    input sf_rsp_t i_sf_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic    o_update_valid,
    output sf_req_t o_update,
    input  logic    i_update_ready,

    output logic    o_retire_valid,
    output retire_t o_retire,

    output logic      o_snp_job_valid,
    output snp_job_t  o_snp_job,
    input  logic      i_snp_job_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // The forwarded state is not needed, since the forwarder's Resp tells
    // whether it kept the line.
    input  logic      i_snp_done_valid,
    input  snp_done_t i_snp_done,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic      o_mem_req_valid,
    output mem_req_t  o_mem_req,
    input  logic      i_mem_req_ready,
    input  logic      i_mem_done_valid,
    input  mem_done_t i_mem_done,

    output logic      o_dat_send_valid,
    output dat_send_t o_dat_send,
    input  logic      i_dat_send_ready,
    input  logic      i_dat_sent_valid,
    input  dat_sent_t i_dat_sent,

    output logic      o_rsp_valid,
    output rsp_flit_t o_rsp,
    input  logic      i_rsp_ready,

    /* verilator lint_off UNUSEDSIGNAL */
    // Only the header fields that identify a CompAck or a write data beat are
    // read here. The data itself goes to the buffer.
    input logic      i_rxrsp_valid,
    input rsp_flit_t i_rxrsp,
    input logic      i_rxdat_valid,
    input dat_flit_t i_rxdat,
    /* verilator lint_on UNUSEDSIGNAL */

    output id_mask_t   o_expect_req_data,
    output id_mask_t   o_lookup_excl,

    // Atomic path
    output req_id_mask_t  o_expect_operand,
    output logic          o_atomic_valid,
    output atomic_issue_t o_atomic,
    input  logic          i_atomic_ready,
    input  logic          i_atomic_done_valid,
    input  atomic_done_t  i_atomic_done,

    output err_event_t o_err,
    output flow_stat_t o_flow_stat
);

  localparam int unsigned ENTRIES = TRK_ENTRIES;
  localparam int unsigned CLIENT_W = $clog2(DB_CLIENTS);

  // Per-entry state
  logic [ENTRIES-1:0] entry_active;
  logic [ENTRIES-1:0] entry_idle;
  logic [ENTRIES-1:0] entry_ack_last;
  trk_req_t [ENTRIES-1:0] entry_req;
  trk_view_t [ENTRIES-1:0] entry_view;
  trk_action_t [ENTRIES-1:0] entry_action;
  trk_todo_t [ENTRIES-1:0] entry_todo;
  trk_owed_t entry_owed[ENTRIES];
  logic [BEATS-1:0] entry_beats[ENTRIES];

  // Events per entry
  logic [ENTRIES-1:0] alloc_hit;
  logic [ENTRIES-1:0] start_hit;
  logic [ENTRIES-1:0] update_done_hit;
  logic [ENTRIES-1:0] snooped_hit;
  logic [ENTRIES-1:0] mem_done_hit;
  logic [ENTRIES-1:0] ack_hit;
  logic [ENTRIES-1:0] beat_hit;
  logic [ENTRIES-1:0] sent_hit;
  trk_todo_t taken[ENTRIES];

  // Atomics
  logic [ENTRIES-1:0] entry_atomic;
  logic [ENTRIES-1:0] alu_request;
  logic [ENTRIES-1:0] alu_line_bad;
  logic [ENTRIES-1:0] alu_taken;
  logic [ENTRIES-1:0] alu_done_hit;
  logic atomic_stat_done;

  // Central rules
  trk_req_t alloc_req;
  trk_req_t lookup_req;
  trk_view_t lookup_result_view;
  trk_view_t start_view;
  trk_step_t start_step;
  logic lookup_held;
  logic lookup_stash;
  logic monitor_pass;
  trk_req_t snooped_req;
  trk_view_t snooped_view;
  trk_action_t snooped_action;
  trk_snooped_t snooped_info;

  // Incoming responses and data
  logic rsp_is_ack;
  logic rsp_not_ours;
  logic [ENTRIES-1:0] rsp_onehot;
  logic [ENTRIES-1:0] ack_ready;
  logic rsp_unexpected;
  logic dat_is_write;
  logic dat_sink;
  logic [ENTRIES-1:0] dat_onehot;
  logic [ENTRIES-1:0] beat_ready;
  logic dat_unexpected;
  logic beat_index;
  logic beat_dirty;
  logic beat_full;
  logic beat_err;

  // Issue and retire
  logic [ENTRIES-1:0] rsp_taken;
  logic [ENTRIES-1:0] dat_taken;
  logic [ENTRIES-1:0] snp_taken;
  logic [ENTRIES-1:0] mem_taken;
  logic [ENTRIES-1:0] upd_taken;
  logic [ENTRIES-1:0] retire_grant;
  logic [ENTRIES-1:0] sched_retire_grant;
  logic [ENTRIES-1:0] ack_retire_hit;
  logic ack_retire;
  logic sched_retire_valid;
  id_t sched_retire_index;
  id_t retire_index;
  trk_req_t retire_req;

  // Errors
  err_event_t rsp_err_event;
  err_event_t dat_err_event;
  err_event_t held_err_r;
  err_event_t err_r;

  function automatic logic [ENTRIES-1:0] id_onehot(input logic valid, input txn_t id);
    for (int n = 0; n < ENTRIES; n++) begin
      id_onehot[n] = valid && (id == txn_t'(n));
    end
  endfunction

  // Allocation
  assign alloc_hit = id_onehot(i_alloc_valid, txn_t'(i_alloc.id));

  always_comb begin
    alloc_req.rn = i_alloc.rn;
    alloc_req.src_id = i_alloc.src_id;
    alloc_req.txn_id = i_alloc.txn_id;
    alloc_req.opcode = i_alloc.opcode;
    alloc_req.line = pa_line(i_alloc.addr);
    alloc_req.qos = i_alloc.qos;
    alloc_req.part_id = i_alloc.part_id;
    alloc_req.below_min = i_alloc.below_min;
    alloc_req.excl = i_alloc.excl;
    alloc_req.stash_valid = i_alloc.stash_valid;
    alloc_req.stash_rn = i_alloc.stash_rn;
    alloc_req.stash_nid = i_alloc.stash_nid;
    alloc_req.snoop_me = i_alloc.snoop_me && (req_kind(i_alloc.opcode) == KIND_ATOMIC);
  end

  // Lookup results
  assign start_hit = id_onehot(
      i_sf_rsp_valid && (i_sf_rsp.op == SF_OP_LOOKUP), txn_t'(i_sf_rsp.id)
  );
  assign update_done_hit = id_onehot(
      i_sf_rsp_valid && (i_sf_rsp.op == SF_OP_UPDATE), txn_t'(i_sf_rsp.id)
  );

  always_comb begin
    lookup_req = '0;
    for (int n = 0; n < ENTRIES; n++) begin
      if (start_hit[n]) begin
        lookup_req = lookup_req | entry_req[n];
      end
    end
  end

  assign lookup_result_view = lookup_view(i_sf_rsp);
  assign lookup_stash = (req_kind(lookup_req.opcode) == KIND_STASH);
  assign start_step = lookup_stash ?
      flow_start_stash(lookup_req, lookup_result_view, monitor_pass) :
      flow_start(lookup_req, lookup_result_view, monitor_pass);
  assign start_view = lookup_stash ?
      flow_start_view_stash(lookup_req, lookup_result_view, start_step) :
      flow_start_view(lookup_req, lookup_result_view, start_step);

  // Flow events
  always_comb begin
    o_flow_stat = '0;
    o_flow_stat.excl_pass = (start_hit != '0) && (start_step.action.grant_err == RESPERR_EXOK);
    o_flow_stat.excl_fail = (start_hit != '0) && start_step.action.excl_fail;
    o_flow_stat.stash_pulled = (snooped_hit != '0) && snooped_info.stash && i_snp_done.data_pull;
    o_flow_stat.stash_declined = (snooped_hit != '0) && snooped_info.stash && !i_snp_done.data_pull;
    o_flow_stat.atomic_done = atomic_stat_done;
  end

  assign lookup_held = lookup_result_view.broadcast ||
      lookup_result_view.presence[lookup_req.rn];

  ahn_trk_monitor u_monitor (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (start_hit != '0),
      .i_rn    (lookup_req.rn),
      .i_line  (lookup_req.line),
      .i_opcode(lookup_req.opcode),
      .i_excl  (lookup_req.excl),
      .i_held  (lookup_held),
      .o_pass  (monitor_pass)
  );

  // Snoop summaries
  assign snooped_hit = id_onehot(i_snp_done_valid, txn_t'(i_snp_done.id));

  always_comb begin
    snooped_req = '0;
    snooped_view = '0;
    snooped_action = '0;
    for (int n = 0; n < ENTRIES; n++) begin
      if (snooped_hit[n]) begin
        snooped_req = snooped_req | entry_req[n];
        snooped_view = snooped_view | entry_view[n];
        snooped_action = snooped_action | entry_action[n];
      end
    end
  end

  assign snooped_info = (req_kind(snooped_req.opcode) == KIND_STASH) ?
      flow_snooped_stash(snooped_req, snooped_view, snooped_action, i_snp_done) :
      flow_snooped(snooped_req, snooped_view, snooped_action, i_snp_done);

  // Memory and buffer completions
  assign mem_done_hit = id_onehot(i_mem_done_valid, txn_t'(i_mem_done.id));
  assign sent_hit = id_onehot(
      i_dat_sent_valid && (i_dat_sent.client == CLIENT_W'(DB_CLIENT_TRACKER)), txn_t'(i_dat_sent.id)
  );

  // CompAck. A back-invalidation never expects one, so a CompAck on its ID is
  // logged here like any other stray. The sink DBID of error responses is
  // dropped without a log entry.
  assign rsp_is_ack = i_rxrsp_valid && (i_rxrsp.opcode == RSP_COMP_ACK);
  assign rsp_not_ours = (i_rxrsp.txn_id == SINK_DBID);
  assign rsp_onehot = id_onehot(rsp_is_ack, i_rxrsp.txn_id);

  always_comb begin
    for (int n = 0; n < ENTRIES; n++) begin
      ack_ready[n] = entry_active[n] && entry_owed[n].ack && !entry_owed[n].lookup &&
          (ack_source(entry_req[n]) == i_rxrsp.src_id);
    end
  end

  assign ack_hit = rsp_onehot & ack_ready;
  assign rsp_unexpected = rsp_is_ack && !rsp_not_ours && (ack_hit == '0);

  // Write data beats. We log every stray beat, on a back-invalidation ID too,
  // because the data buffer leaves write data to us and no other unit expects it.
  assign dat_is_write = i_rxdat_valid && ((i_rxdat.opcode == DAT_COPY_BACK_WR_DATA) ||
                                          (i_rxdat.opcode == DAT_NON_COPY_BACK_WR_DATA));
  assign dat_sink = (i_rxdat.txn_id == SINK_DBID);
  assign dat_onehot = id_onehot(
      dat_is_write && (i_rxdat.data_id < dataid_t'(BEATS)), i_rxdat.txn_id
  );
  assign beat_index = i_rxdat.data_id[0];
  assign beat_dirty = i_rxdat.resp[2];
  assign beat_full = (i_rxdat.be == '1);
  assign beat_err = (i_rxdat.resp_err == RESPERR_DERR) || (i_rxdat.resp_err == RESPERR_NDERR);

  always_comb begin
    for (int n = 0; n < ENTRIES; n++) begin
      beat_ready[n] = entry_owed[n].wdata && !entry_beats[n][beat_index] &&
          (wdata_opcode(entry_req[n].opcode) == i_rxdat.opcode) &&
          (entry_req[n].src_id == i_rxdat.src_id);
    end
  end

  assign beat_hit = dat_onehot & beat_ready;
  assign dat_unexpected = dat_is_write && !dat_sink && (beat_hit == '0);

  // Entries
  for (genvar n = 0; n < ENTRIES; n++) begin : g_entry
    assign taken[n] = '{
            snp: snp_taken[n],
            mem: mem_taken[n],
            rsp: rsp_taken[n],
            dat: dat_taken[n],
            upd: upd_taken[n],
            alu: alu_taken[n]
        };

    ahn_trk_entry u_entry (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_alloc       (alloc_hit[n]),
        .i_alloc_req   (alloc_req),
        .i_start       (start_hit[n]),
        .i_start_view  (start_view),
        .i_start_step  (start_step),
        .i_snooped     (snooped_hit[n]),
        .i_snooped_info(snooped_info),
        .i_mem_done    (mem_done_hit[n]),
        .i_mem_done_op (i_mem_done.op),
        .i_mem_done_err(i_mem_done.err),
        .i_beat        (beat_hit[n]),
        .i_beat_index  (beat_index),
        .i_beat_dirty  (beat_dirty),
        .i_beat_full   (beat_full),
        .i_beat_err    (beat_err),
        .i_ack         (ack_hit[n]),
        .i_sent        (sent_hit[n]),
        .i_alu_done    (alu_done_hit[n]),
        .i_update_done (update_done_hit[n]),
        .i_taken       (taken[n]),
        .i_retire      (retire_grant[n]),
        .o_active      (entry_active[n]),
        .o_req         (entry_req[n]),
        .o_view        (entry_view[n]),
        .o_action      (entry_action[n]),
        .o_todo        (entry_todo[n]),
        .o_owed        (entry_owed[n]),
        .o_beats       (entry_beats[n]),
        .o_idle        (entry_idle[n]),
        .o_ack_last    (entry_ack_last[n])
    );

    assign entry_atomic[n] = (req_kind(entry_req[n].opcode) == KIND_ATOMIC);
    assign alu_request[n] = entry_todo[n].alu;
    assign alu_line_bad[n] = entry_action[n].alu_bad;
  end

  ahn_trk_atomic #(
      .ENTRIES(ENTRIES)
  ) u_atomic (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_request    (alu_request),
      .i_line_bad   (alu_line_bad),
      .o_taken      (alu_taken),
      .o_issue_valid(o_atomic_valid),
      .o_issue      (o_atomic),
      .i_issue_ready(i_atomic_ready),
      .i_done_valid (i_atomic_done_valid),
      .i_done       (i_atomic_done),
      .o_done       (alu_done_hit),
      .o_stat_done  (atomic_stat_done)
  );

  // Outputs
  ahn_trk_issue #(
      .ENTRIES(ENTRIES)
  ) u_issue (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_home_nid      (i_home_nid),
      .i_todo          (entry_todo),
      .i_req           (entry_req),
      .i_view          (entry_view),
      .i_action        (entry_action),
      .o_rsp_taken     (rsp_taken),
      .o_dat_taken     (dat_taken),
      .o_snp_taken     (snp_taken),
      .o_mem_taken     (mem_taken),
      .o_upd_taken     (upd_taken),
      .o_rsp_valid     (o_rsp_valid),
      .o_rsp           (o_rsp),
      .i_rsp_ready     (i_rsp_ready),
      .o_dat_send_valid(o_dat_send_valid),
      .o_dat_send      (o_dat_send),
      .i_dat_send_ready(i_dat_send_ready),
      .o_snp_job_valid (o_snp_job_valid),
      .o_snp_job       (o_snp_job),
      .i_snp_job_ready (i_snp_job_ready),
      .o_mem_req_valid (o_mem_req_valid),
      .o_mem_req       (o_mem_req),
      .i_mem_req_ready (i_mem_req_ready),
      .o_update_valid  (o_update_valid),
      .o_update        (o_update),
      .i_update_ready  (i_update_ready)
  );

  // Retire. A CompAck that is the last thing owed retires its entry in the
  // cycle it arrives, which keeps the ID turnaround inside its budget. The
  // scheduled pick yields to it and is taken in a later cycle.
  assign ack_retire_hit = ack_hit & entry_ack_last;
  assign ack_retire = (ack_retire_hit != '0);

  ahn_trk_sched #(
      .WIDTH(ENTRIES),
      .GROUP(TRK_GROUP)
  ) u_retire_sched (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(entry_idle),
      .i_accept (sched_retire_valid && !ack_retire),
      .o_valid  (sched_retire_valid),
      .o_grant  (sched_retire_grant),
      .o_index  (sched_retire_index)
  );

  assign o_retire_valid = ack_retire || sched_retire_valid;
  assign retire_grant   = ack_retire ? ack_retire_hit : sched_retire_grant;
  assign retire_index   = ack_retire ? i_rxrsp.txn_id[ID_W-1:0] : sched_retire_index;

  // Retired entry
  always_comb begin
    retire_req = '0;
    for (int n = 0; n < ENTRIES; n++) begin
      if (retire_grant[n]) begin
        retire_req = retire_req | entry_req[n];
      end
    end
  end

  // Retire
  assign o_retire.id = retire_index;
  assign o_retire.part_id = retire_req.part_id;
  assign o_retire.req_class = qos_class(retire_req.qos);

  // Write data expected per ID. The operand of an atomic goes to the operand
  // store instead of the buffer line, and only a beat that passes our source
  // and repeat checks is stored.
  always_comb begin
    o_expect_req_data = '0;
    o_expect_operand = '0;
    for (int n = 0; n < ENTRIES; n++) begin
      o_expect_req_data[n] = entry_owed[n].wdata && !entry_atomic[n];
      o_expect_operand[n] = beat_ready[n] && entry_atomic[n] &&
          (i_rxdat.data_id < dataid_t'(BEATS));
    end
  end

  // Exclusive CleanUnique per ID, for the filter's lookup
  always_comb begin
    o_lookup_excl = '0;
    for (int n = 0; n < ENTRIES; n++) begin
      o_lookup_excl[n] = entry_req[n].excl && (entry_req[n].opcode == REQ_CLEAN_UNIQUE);
    end
  end

  // Protocol errors. A data error in the same cycle as a response error is
  // held for one cycle so that both reach the log.
  always_comb begin
    rsp_err_event = '0;
    rsp_err_event.valid = rsp_unexpected;
    rsp_err_event.code = ERR_UNEXPECTED_RSP;
    rsp_err_event.src_id = i_rxrsp.src_id;
    rsp_err_event.txn_id = i_rxrsp.txn_id;
    dat_err_event = '0;
    dat_err_event.valid = dat_unexpected;
    dat_err_event.code = ERR_UNEXPECTED_DAT;
    dat_err_event.src_id = i_rxdat.src_id;
    dat_err_event.txn_id = i_rxdat.txn_id;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= '0;
      held_err_r <= '0;
    end else if (held_err_r.valid) begin
      err_r <= held_err_r;
      held_err_r <= rsp_err_event.valid ? rsp_err_event : dat_err_event;
    end else if (rsp_err_event.valid) begin
      err_r <= rsp_err_event;
      held_err_r <= dat_err_event;
    end else begin
      err_r <= dat_err_event;
    end
  end

  assign o_err = err_r;

`ifndef SYNTHESIS
  // Shadow record of retired IDs
  logic [ENTRIES-1:0] retired_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retired_r <= '0;
    end else begin
      retired_r <= (retired_r & ~alloc_hit) | (o_retire_valid ? retire_grant : '0);
    end
  end

  a_alloc_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid |-> (i_alloc.id < id_t'(ENTRIES)));
  a_alloc_supported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> (req_supported(
      i_alloc.opcode
  ) && (req_kind(
      i_alloc.opcode
  ) != KIND_CREDIT)));
  a_lookup_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (start_hit != '0) |-> ((start_hit & entry_active) != '0));
  a_no_double_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_retire_valid |-> ((retire_grant & retired_r) == '0));
  a_retire_nothing_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_retire_valid |-> ((retire_grant & ~entry_idle & ~ack_retire_hit) == '0));
  a_retire_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_retire_valid |-> (retire_grant == (ENTRIES'(1) << retire_index)));
  a_one_retire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(retire_grant));
`endif

endmodule

// Snoop engine. The sender takes jobs and sends their snoops, and this
// module keeps, for every ID, the targets that still owe a response, the data
// responses still owing their second beat and a running summary. A job whose
// targets have all answered is reported on o_done, one per cycle, lowest ID
// first. The collector opens a job from a register one cycle after it is
// taken, so nothing of the job port reaches the done pick.
module ahn_snoop
  import ahn_pkg::*;
  import ahn_snoop_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input node_t i_home_nid,
    input node_t i_rn_base,

    // Jobs
    input  logic     i_trk_job_valid,
    input  snp_job_t i_trk_job,
    output logic     o_trk_job_ready,
    input  logic     i_binv_job_valid,
    input  snp_job_t i_binv_job,
    output logic     o_binv_job_ready,

    // Summary
    output logic      o_done_valid,
    output snp_done_t o_done,

    // TXSNP
    output logic      o_snp_valid,
    output snp_flit_t o_snp,
    input  logic      i_snp_ready,

    // RXRSP and RXDAT heads, taken every cycle
    input logic      i_rxrsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // routing, DBID and credit fields are not used by snoop responses
    input rsp_flit_t i_rxrsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      i_rxdat_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // the data itself goes to the data buffer
    input dat_flit_t i_rxdat,
    /* verilator lint_on UNUSEDSIGNAL */

    output id_mask_t   o_expect_snp_data,
    output logic       o_snp_beat_counted,
    output err_event_t o_err
);

  function automatic logic opcode_has_data(input snp_op_e opcode);
    unique case (opcode)
      SNP_MAKE_INVALID, SNP_MAKE_INVALID_STASH, SNP_STASH_UNIQUE, SNP_STASH_SHARED:
      opcode_has_data = 1'b0;
      default: opcode_has_data = 1'b1;
    endcase
  endfunction

  function automatic rn_mask_t rn_onehot(input rn_t rn);
    rn_onehot = '0;
    rn_onehot[rn] = 1'b1;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // only the target fields of a job make up its send set
  function automatic rn_mask_t send_set(input snp_job_t job);
    send_set = job.targets | (job.fwd_valid ? rn_onehot(job.fwd_rn) : '0) |
        (job.stash_valid ? rn_onehot(job.stash_rn) : '0);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Per-ID collection state
  id_mask_t                          active_r;
  id_mask_t                          active_nxt;
  rn_mask_t  [NUM_ID-1:0]            pending_r;
  rn_mask_t  [NUM_ID-1:0]            pending_nxt;
  rn_mask_t  [NUM_ID-1:0]            owing_r;
  rn_mask_t  [NUM_ID-1:0]            owing_nxt;
  rn_mask_t  [NUM_ID-1:0]            owed_beat_r;
  rn_mask_t  [NUM_ID-1:0]            owed_beat_nxt;
  snp_done_t [NUM_ID-1:0]            summary_r;
  snp_done_t [NUM_ID-1:0]            summary_nxt;
  logic      [NUM_ID-1:0][BEATS-1:0] beat_full_r;
  logic      [NUM_ID-1:0][BEATS-1:0] beat_full_nxt;
  line_t     [NUM_ID-1:0]            line_r;
  id_mask_t                          has_data_r;
  id_mask_t                          has_data_nxt;
  id_mask_t                          stash_r;
  rn_t       [NUM_ID-1:0]            stash_rn_r;
  id_mask_t                          complete_r;
  id_mask_t                          complete_nxt;
  id_mask_t                          done_select_r;
  id_mask_t                          done_select_nxt;
  logic                              done_pick;
  id_t                               done_pick_id;
  snp_done_t                         done_summary;
  logic                              done_full;

  // Job intake and snoop issue

  logic                              job_push;
  snp_job_t                          job_in;
  id_mask_t                          queued;
  logic                              issue_valid;
  id_t                               issue_id;
  rn_mask_t                          issue_unsent;

  ahn_snoop_issue u_issue (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_home_nid      (i_home_nid),
      .i_rn_base       (i_rn_base),
      .i_trk_job_valid (i_trk_job_valid),
      .i_trk_job       (i_trk_job),
      .o_trk_job_ready (o_trk_job_ready),
      .i_binv_job_valid(i_binv_job_valid),
      .i_binv_job      (i_binv_job),
      .o_binv_job_ready(o_binv_job_ready),
      .o_open_valid    (job_push),
      .o_open_job      (job_in),
      .o_queued        (queued),
      .o_issue_valid   (issue_valid),
      .o_issue_id      (issue_id),
      .o_issue_unsent  (issue_unsent),
      .o_snp_valid     (o_snp_valid),
      .o_snp           (o_snp),
      .i_snp_ready     (i_snp_ready)
  );

  // The job opens in the next cycle from a register. Its first snoop
  // leaves one cycle later still, so no answer can come before the open.
  logic        open_valid_r;
  snoop_open_t open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_valid_r <= 1'b0;
    end else begin
      open_valid_r <= job_push;
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_push) begin
      open_r.id <= job_in.id;
      open_r.targets <= send_set(job_in);
      open_r.has_data <= opcode_has_data(job_in.opcode) || job_in.fwd_valid;
      open_r.stash_valid <= job_in.stash_valid;
      open_r.stash_rn <= job_in.stash_rn;
      open_r.line <= job_in.line;
    end
  end

  // ------------------------------------------------------------------
  // Response capture
  // ------------------------------------------------------------------

  snoop_rsp_t rsp_r;
  snoop_rsp_t dat_r;
  node_t      rsp_offset;
  node_t      dat_offset;
  logic       rsp_take;
  logic       dat_take;
  logic       rsp_id_ok;
  logic       rsp_rn_ok;
  logic       dat_id_ok;
  logic       dat_rn_ok;
  logic       rsp_first;
  logic       dat_first_in;
  logic       dat_second_in;

  assign rsp_offset = i_rxrsp.src_id - i_rn_base;
  assign dat_offset = i_rxdat.src_id - i_rn_base;
  assign rsp_take = i_rxrsp_valid &&
                    ((i_rxrsp.opcode == RSP_SNP_RESP) || (i_rxrsp.opcode == RSP_SNP_RESP_FWDED));
  assign dat_take = i_rxdat_valid &&
                    ((i_rxdat.opcode == DAT_SNP_RESP_DATA) ||
                     (i_rxdat.opcode == DAT_SNP_RESP_DATA_PTL) ||
                     (i_rxdat.opcode == DAT_SNP_RESP_DATA_FWDED));
  assign rsp_id_ok = (i_rxrsp.txn_id < TXN_W'(NUM_ID));
  assign rsp_rn_ok = (rsp_offset < node_t'(NUM_RN));
  assign dat_id_ok = (i_rxdat.txn_id < TXN_W'(NUM_ID));
  assign dat_rn_ok = (dat_offset < node_t'(NUM_RN));

  // Match verdicts, taken with the flit. The reads of the flit's ID are a
  // kept module, for the reason given at the fold.
  ahn_snoop_match u_match (
      .i_active      (active_r),
      .i_pending     (pending_r),
      .i_owing       (owing_r),
      .i_owed_beat   (owed_beat_r),
      .i_queued      (queued),
      .i_issue_valid (issue_valid),
      .i_issue_id    (issue_id),
      .i_issue_unsent(issue_unsent),
      .i_rsp_valid   (rsp_take),
      .i_rsp_id_ok   (rsp_id_ok),
      .i_rsp_id      (i_rxrsp.txn_id[ID_W-1:0]),
      .i_rsp_rn_ok   (rsp_rn_ok),
      .i_rsp_rn      (rsp_offset[RN_W-1:0]),
      .i_dat_valid   (dat_take),
      .i_dat_id_ok   (dat_id_ok),
      .i_dat_id      (i_rxdat.txn_id[ID_W-1:0]),
      .i_dat_rn_ok   (dat_rn_ok),
      .i_dat_rn      (dat_offset[RN_W-1:0]),
      .i_dat_beat    (i_rxdat.data_id[0]),
      .i_dat_beat_ok (!i_rxdat.data_id[1]),
      .i_last_rsp    (rsp_r),
      .i_last_dat    (dat_r),
      .o_rsp_first   (rsp_first),
      .o_dat_first   (dat_first_in),
      .o_dat_second  (dat_second_in)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r.valid <= 1'b0;
      dat_r.valid <= 1'b0;
    end else begin
      rsp_r.valid <= rsp_take;
      dat_r.valid <= dat_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rsp_take) begin
      rsp_r.id_ok <= rsp_id_ok;
      rsp_r.id <= i_rxrsp.txn_id[ID_W-1:0];
      rsp_r.rn_ok <= rsp_rn_ok;
      rsp_r.rn <= rsp_offset[RN_W-1:0];
      rsp_r.txn_id <= i_rxrsp.txn_id;
      rsp_r.src_id <= i_rxrsp.src_id;
      rsp_r.resp <= i_rxrsp.resp;
      rsp_r.fwd_state <= i_rxrsp.fwd_state;
      rsp_r.resp_err <= i_rxrsp.resp_err;
      rsp_r.fwded <= (i_rxrsp.opcode == RSP_SNP_RESP_FWDED);
      rsp_r.data_pull <= i_rxrsp.data_pull;
      rsp_r.beat <= 1'b0;
      rsp_r.beat_ok <= 1'b0;
      rsp_r.beat_full <= 1'b0;
      rsp_r.buffered <= 1'b0;
      rsp_r.first <= rsp_first;
      rsp_r.second <= 1'b0;
    end
    if (dat_take) begin
      dat_r.id_ok <= dat_id_ok;
      dat_r.id <= i_rxdat.txn_id[ID_W-1:0];
      dat_r.rn_ok <= dat_rn_ok;
      dat_r.rn <= dat_offset[RN_W-1:0];
      dat_r.txn_id <= i_rxdat.txn_id;
      dat_r.src_id <= i_rxdat.src_id;
      dat_r.resp <= i_rxdat.resp;
      dat_r.fwd_state <= i_rxdat.fwd_state;
      dat_r.resp_err <= i_rxdat.resp_err;
      dat_r.fwded <= (i_rxdat.opcode == DAT_SNP_RESP_DATA_FWDED);
      dat_r.data_pull <= 1'b0;
      dat_r.beat <= i_rxdat.data_id[0];
      dat_r.beat_ok <= !i_rxdat.data_id[1];
      dat_r.beat_full <= (i_rxdat.be == '1);
      dat_r.buffered <= dat_id_ok && o_expect_snp_data[i_rxdat.txn_id[ID_W-1:0]];
      dat_r.first <= dat_first_in;
      dat_r.second <= dat_second_in;
    end
  end

  // ------------------------------------------------------------------
  // Collection
  // ------------------------------------------------------------------

  logic      rsp_match;
  logic      dat_first;
  logic      dat_second;
  logic      dat_match;
  snp_done_t rsp_summary;
  snp_done_t dat_summary;

  // The reads of the response's ID are a module that synthesis keeps apart.
  // Flattened, every per-ID write below sees the shared match select its own
  // bits under a rare ID decode, and ABC runs for hours proving it.
  ahn_snoop_fold u_fold (
      .i_summary    (summary_r),
      .i_has_data   (has_data_r),
      .i_stash      (stash_r),
      .i_stash_rn   (stash_rn_r),
      .i_rsp        (rsp_r),
      .i_dat        (dat_r),
      .o_rsp_match  (rsp_match),
      .o_dat_first  (dat_first),
      .o_dat_second (dat_second),
      .o_rsp_summary(rsp_summary),
      .o_dat_summary(dat_summary)
  );

  assign dat_match = dat_first || dat_second;

  // The data buffer merges the beat it took last cycle only if it counts
  assign o_snp_beat_counted = dat_match;

  // Job open, responses folded in, done closes
  always_comb begin
    for (int id = 0; id < NUM_ID; id++) begin
      active_nxt[id] = active_r[id];
      pending_nxt[id] = pending_r[id];
      owing_nxt[id] = owing_r[id];
      owed_beat_nxt[id] = owed_beat_r[id];
      summary_nxt[id] = summary_r[id];
      beat_full_nxt[id] = beat_full_r[id];
      has_data_nxt[id] = has_data_r[id];

      if (done_select_r[id]) begin
        active_nxt[id] = 1'b0;
      end

      if (rsp_match && (rsp_r.id == id_t'(id))) begin
        pending_nxt[id][rsp_r.rn] = 1'b0;
        summary_nxt[id] = rsp_summary;
      end

      if (dat_match && (dat_r.id == id_t'(id))) begin
        if (dat_first) begin
          pending_nxt[id][dat_r.rn] = 1'b0;
          owing_nxt[id][dat_r.rn] = 1'b1;
          owed_beat_nxt[id][dat_r.rn] = !dat_r.beat;
        end else begin
          owing_nxt[id][dat_r.rn] = 1'b0;
        end
        summary_nxt[id] = dat_summary;
        if (has_data_r[id]) begin
          beat_full_nxt[id][dat_r.beat] |= dat_r.beat_full;
        end
      end

      if (open_valid_r && (open_r.id == id_t'(id))) begin
        active_nxt[id] = 1'b1;
        pending_nxt[id] = open_r.targets;
        owing_nxt[id] = '0;
        summary_nxt[id] = '0;
        summary_nxt[id].id = id_t'(id);
        summary_nxt[id].fwd_state = RESP_I;
        beat_full_nxt[id] = '0;
        has_data_nxt[id] = open_r.has_data;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r  <= '0;
      pending_r <= '0;
      owing_r   <= '0;
    end else begin
      active_r  <= active_nxt;
      pending_r <= pending_nxt;
      owing_r   <= owing_nxt;
    end
  end

  // The DataID still owed is read only while its owing bit is set
  always_ff @(posedge i_clk) begin
    summary_r   <= summary_nxt;
    beat_full_r <= beat_full_nxt;
    has_data_r  <= has_data_nxt;
    owed_beat_r <= owed_beat_nxt;
  end

  // Line of each open job, for the error log, and its stash target
  always_ff @(posedge i_clk) begin
    if (open_valid_r) begin
      line_r[open_r.id] <= open_r.line;
      stash_rn_r[open_r.id] <= open_r.stash_rn;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stash_r <= '0;
    end else if (open_valid_r) begin
      stash_r[open_r.id] <= open_r.stash_valid;
    end
  end

  // Completion and the done pick are registered from the next state, so
  // complete_r always equals the check on the current state and
  // done_select_r its lowest set bit. Both are computed in a module that
  // synthesis keeps apart, because the zero tests are almost never true under
  // random simulation and ABC's choice computation stalls on them and on
  // everything they steer.
  ahn_snoop_done u_done (
      .i_active  (active_nxt),
      .i_pending (pending_nxt),
      .i_owing   (owing_nxt),
      .o_complete(complete_nxt),
      .o_select  (done_select_nxt)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      complete_r <= '0;
    end else begin
      complete_r <= complete_nxt;
    end
  end

  assign o_expect_snp_data = active_r & ~complete_r & has_data_r;

  // ------------------------------------------------------------------
  // Done
  // ------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_select_r <= '0;
    end else begin
      done_select_r <= done_select_nxt;
    end
  end

  assign done_pick = (done_select_r != '0);

  always_comb begin
    done_pick_id = '0;
    done_summary = '0;
    done_full = 1'b0;
    for (int id = 0; id < NUM_ID; id++) begin
      done_pick_id = done_pick_id | (id_t'(id) & {ID_W{done_select_r[id]}});
      done_summary = done_summary | (summary_r[id] & {$bits(snp_done_t) {done_select_r[id]}});
      done_full = done_full | (done_select_r[id] && (beat_full_r[id] == '1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done_valid <= 1'b0;
    end else begin
      o_done_valid <= done_pick;
    end
  end

  always_ff @(posedge i_clk) begin
    if (done_pick) begin
      o_done <= done_summary;
      o_done.data_full <= done_full;
    end
  end

  // ------------------------------------------------------------------
  // Errors
  // ------------------------------------------------------------------

  // The response and the data beat of one cycle can each make an event. The
  // log takes one per cycle, so the data beat's event waits a cycle when both
  // come, the same way as in the tracker.
  //
  // The data buffer leaves snoop data to us, so a beat is logged here when it
  // does not count or when the buffer dropped it (data to a dataless snoop).
  // Anything on the sink DBID is dropped quietly.
  logic       rsp_stray;
  logic       dat_stray;
  err_event_t rsp_event;
  err_event_t dat_event;
  err_event_t held_event_r;

  assign rsp_stray = rsp_r.valid && !rsp_match && (rsp_r.txn_id != SINK_DBID);
  assign dat_stray = dat_r.valid && !(dat_match && dat_r.buffered) && (dat_r.txn_id != SINK_DBID);

  always_comb begin
    rsp_event = '0;
    rsp_event.src_id = rsp_r.src_id;
    rsp_event.txn_id = rsp_r.txn_id;
    if (rsp_stray) begin
      rsp_event.valid = 1'b1;
      rsp_event.code  = ERR_UNEXPECTED_RSP;
    end else if (rsp_match && rsp_r.resp_err[1]) begin
      rsp_event.valid = 1'b1;
      rsp_event.code  = ERR_SNOOP;
      rsp_event.addr  = {line_r[rsp_r.id], LINE_OFFSET_W'(0)};
    end
  end

  always_comb begin
    dat_event = '0;
    dat_event.src_id = dat_r.src_id;
    dat_event.txn_id = dat_r.txn_id;
    if (dat_stray) begin
      dat_event.valid = 1'b1;
      dat_event.code  = ERR_UNEXPECTED_DAT;
    end else if (dat_match && dat_r.resp_err[1]) begin
      dat_event.valid = 1'b1;
      dat_event.code  = ERR_SNOOP;
      dat_event.addr  = {line_r[dat_r.id], LINE_OFFSET_W'(0)};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_err <= '0;
      held_event_r <= '0;
    end else if (held_event_r.valid) begin
      o_err <= held_event_r;
      held_event_r <= rsp_event.valid ? rsp_event : dat_event;
    end else if (rsp_event.valid) begin
      o_err <= rsp_event;
      held_event_r <= dat_event;
    end else begin
      o_err <= dat_event;
    end
  end

`ifndef SYNTHESIS
  id_mask_t complete_check;
  id_mask_t summary_moved;

  // A summary changes only when its job opens or an answer counts
  always_comb begin
    for (int id = 0; id < NUM_ID; id++) begin
      complete_check[id] = active_r[id] && (pending_r[id] == '0) && (owing_r[id] == '0);
      summary_moved[id] = (summary_nxt[id] != summary_r[id]) ||
          (beat_full_nxt[id] != beat_full_r[id]) || (has_data_nxt[id] != has_data_r[id]);
      if ((open_valid_r && (open_r.id == id_t'(id))) || (rsp_match && (rsp_r.id == id_t'(id))) ||
          (dat_match && (dat_r.id == id_t'(id)))) begin
        summary_moved[id] = 1'b0;
      end
    end
  end

  a_job_id_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    job_push |-> !active_r[job_in.id] && !(open_valid_r && (open_r.id == job_in.id)));
  a_open_id_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_valid_r |-> !active_r[open_r.id]);
  a_summary_by_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) summary_moved == '0);
  a_match_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(dat_first && dat_second));
  a_stash_target_in_targets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    job_push && job_in.stash_valid |-> job_in.targets[job_in.stash_rn] && !job_in.fwd_valid);
  a_job_id_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_push |-> (32'(job_in.id) < NUM_ID));
  a_owing_was_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pending_r & owing_r) == '0);
  a_done_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_pick |-> active_r[done_pick_id] && complete_r[done_pick_id]);
  a_complete_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) complete_r == complete_check);
  a_done_lowest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_select_r == (complete_r & (~complete_r + 1'b1)));
`endif

  // Response count at the ports
  // These checks see the ports only. Simulation compiles them, and so does
  // make formal, which proves them at three IDs and three requesters and
  // at eight IDs and two. A job is open from its handshake to its done
  // report. Each target answers once, after its snoop has left, with a
  // response or with two data beats, one of DataID 0 and one of DataID 1,
  // and we keep the holders that its answer reports. Anything else from a
  // target is a stray that must not count. Once every target has answered,
  // o_done may be idle for at most DONE_IDLE_MAX cycles, which covers the
  // response register and the registered completion.
`ifndef SYNTHESIS
  `define AHN_SNOOP_COUNT_CHECK
`endif
`ifdef FORMAL
  `define AHN_SNOOP_COUNT_CHECK
`endif
`ifdef AHN_SNOOP_COUNT_CHECK
  localparam int unsigned DONE_IDLE_MAX = 2;
  localparam logic [1:0] STATE_I = 2'b00;

  id_mask_t                   count_open_r;
  rn_mask_t [NUM_ID-1:0]      count_targets_r;
  rn_mask_t [NUM_ID-1:0]      count_snooped_r;
  rn_mask_t [NUM_ID-1:0]      count_half_r;
  rn_mask_t [NUM_ID-1:0]      count_half_beat_r;
  rn_mask_t [NUM_ID-1:0]      count_answered_r;
  rn_mask_t [NUM_ID-1:0]      count_holders_r;
  logic     [NUM_ID-1:0][1:0] count_idle_r;

  logic                       count_push;
  /* verilator lint_off UNUSEDSIGNAL */  // only the ID and target fields of a job are counted
  snp_job_t                   count_job;
  /* verilator lint_on UNUSEDSIGNAL */
  rn_mask_t                   count_job_targets;
  logic                       count_sent;
  logic                       count_sent_ok;
  id_t                        count_sent_id;
  rn_t                        count_sent_rn;
  node_t                      count_sent_offset;
  logic                       count_rsp;
  logic                       count_rsp_ok;
  id_t                        count_rsp_id;
  rn_t                        count_rsp_rn;
  node_t                      count_rsp_offset;
  logic                       count_rsp_first;
  logic                       count_dat;
  logic                       count_dat_ok;
  id_t                        count_dat_id;
  rn_t                        count_dat_rn;
  node_t                      count_dat_offset;
  logic                       count_dat_fresh;
  logic                       count_dat_first;
  logic                       count_dat_second;
  logic                       count_done_ok;
  id_t                        count_done_id;
  id_mask_t                   count_complete;

  // Port events
  assign count_push = o_trk_job_ready || o_binv_job_ready;
  assign count_job = o_binv_job_ready ? i_binv_job : i_trk_job;
  assign count_job_targets = count_job.targets |
      (count_job.fwd_valid ? (rn_mask_t'(1) << count_job.fwd_rn) : '0) |
      (count_job.stash_valid ? (rn_mask_t'(1) << count_job.stash_rn) : '0);

  assign count_sent = o_snp_valid && i_snp_ready;
  assign count_sent_offset = o_snp.tgt_id - i_rn_base;
  assign count_sent_id = o_snp.txn_id[ID_W-1:0];
  assign count_sent_rn = count_sent_offset[RN_W-1:0];
  assign count_sent_ok = (o_snp.txn_id < TXN_W'(NUM_ID)) && (count_sent_offset < node_t'(NUM_RN));

  assign count_rsp = i_rxrsp_valid &&
      ((i_rxrsp.opcode == RSP_SNP_RESP) || (i_rxrsp.opcode == RSP_SNP_RESP_FWDED));
  assign count_rsp_offset = i_rxrsp.src_id - i_rn_base;
  assign count_rsp_id = i_rxrsp.txn_id[ID_W-1:0];
  assign count_rsp_rn = count_rsp_offset[RN_W-1:0];
  assign count_rsp_ok = count_rsp && (i_rxrsp.txn_id < TXN_W'(NUM_ID)) &&
      (count_rsp_offset < node_t'(NUM_RN));

  assign count_dat = i_rxdat_valid &&
      ((i_rxdat.opcode == DAT_SNP_RESP_DATA) || (i_rxdat.opcode == DAT_SNP_RESP_DATA_PTL) ||
       (i_rxdat.opcode == DAT_SNP_RESP_DATA_FWDED));
  assign count_dat_offset = i_rxdat.src_id - i_rn_base;
  assign count_dat_id = i_rxdat.txn_id[ID_W-1:0];
  assign count_dat_rn = count_dat_offset[RN_W-1:0];
  assign count_dat_ok = count_dat && (i_rxdat.txn_id < TXN_W'(NUM_ID)) &&
      (count_dat_offset < node_t'(NUM_RN)) && !i_rxdat.data_id[1];

  assign count_done_id = o_done.id;
  assign count_done_ok = 32'(o_done.id) < NUM_ID;

  // First answers. A response and a data beat from one target in one cycle
  // make two answers, and the response is taken as the first.
  assign count_rsp_first = count_rsp_ok && count_open_r[count_rsp_id] &&
      count_snooped_r[count_rsp_id][count_rsp_rn] &&
      !count_answered_r[count_rsp_id][count_rsp_rn] && !count_half_r[count_rsp_id][count_rsp_rn];
  assign count_dat_fresh = count_dat_ok && count_open_r[count_dat_id] &&
      count_snooped_r[count_dat_id][count_dat_rn] &&
      !count_answered_r[count_dat_id][count_dat_rn] &&
      !(count_rsp_first && (count_rsp_id == count_dat_id) && (count_rsp_rn == count_dat_rn));
  assign count_dat_first = count_dat_fresh && !count_half_r[count_dat_id][count_dat_rn];
  assign count_dat_second = count_dat_fresh && count_half_r[count_dat_id][count_dat_rn] &&
      (i_rxdat.data_id[0] != count_half_beat_r[count_dat_id][count_dat_rn]);

  always_comb begin
    for (int id = 0; id < NUM_ID; id++) begin
      count_complete[id] = count_open_r[id] && (count_answered_r[id] == count_targets_r[id]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_open_r      <= '0;
      count_targets_r   <= '0;
      count_snooped_r   <= '0;
      count_half_r      <= '0;
      count_half_beat_r <= '0;
      count_answered_r  <= '0;
      count_holders_r   <= '0;
      count_idle_r      <= '0;
    end else begin
      for (int id = 0; id < NUM_ID; id++) begin
        if (count_complete[id] && !o_done_valid) begin
          count_idle_r[id] <= count_idle_r[id] + 1'b1;
        end
      end

      if (count_sent && count_sent_ok) begin
        count_snooped_r[count_sent_id][count_sent_rn] <= 1'b1;
      end
      if (count_rsp_first) begin
        count_answered_r[count_rsp_id][count_rsp_rn] <= 1'b1;
        count_holders_r[count_rsp_id][count_rsp_rn]  <= (i_rxrsp.resp[1:0] != STATE_I);
      end
      if (count_dat_first) begin
        count_half_r[count_dat_id][count_dat_rn]      <= 1'b1;
        count_half_beat_r[count_dat_id][count_dat_rn] <= i_rxdat.data_id[0];
        count_holders_r[count_dat_id][count_dat_rn]   <= (i_rxdat.resp[1:0] != STATE_I);
      end
      if (count_dat_second) begin
        count_half_r[count_dat_id][count_dat_rn]     <= 1'b0;
        count_answered_r[count_dat_id][count_dat_rn] <= 1'b1;
      end

      if (o_done_valid && count_done_ok) begin
        count_open_r[count_done_id] <= 1'b0;
      end
      if (count_push && (32'(count_job.id) < NUM_ID)) begin
        count_open_r[count_job.id]     <= 1'b1;
        count_targets_r[count_job.id]  <= count_job_targets;
        count_snooped_r[count_job.id]  <= '0;
        count_half_r[count_job.id]     <= '0;
        count_answered_r[count_job.id] <= '0;
        count_holders_r[count_job.id]  <= '0;
        count_idle_r[count_job.id]     <= '0;
      end
    end
  end

  a_snoop_to_open_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !count_sent || (count_sent_ok && count_open_r[count_sent_id] &&
                    count_targets_r[count_sent_id][count_sent_rn] &&
                    !count_snooped_r[count_sent_id][count_sent_rn]));
  a_done_after_every_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_done_valid || (count_done_ok && count_complete[count_done_id] &&
                      (count_snooped_r[count_done_id] == count_targets_r[count_done_id])));
  a_done_holders :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_done_valid || !count_done_ok || (o_done.holders == count_holders_r[count_done_id]));
  for (genvar id = 0; id < NUM_ID; id++) begin : g_count_check
    a_done_within :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_idle_r[id] <= 2'(DONE_IDLE_MAX));
  end
  `undef AHN_SNOOP_COUNT_CHECK
`endif

endmodule

// One tracker entry. It keeps its request, the filter view of the line, the
// results that came back, and two bit sets, one for work still to issue and
// one for messages still owed. The lookup result loads the first step. Once
// no snoop, memory access or write data is outstanding, we ask the decision
// unit of our group for the next step, and the entry is idle when both sets
// are empty.
module ahn_trk_entry
  import ahn_pkg::*;
  import ahn_trk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic       i_alloc,
    input trk_req_t   i_alloc_req,
    input trk_flags_t i_alloc_flags,

    input logic      i_start,
    input trk_view_t i_start_view,
    input trk_step_t i_start_step,

    input logic      i_decide,
    input trk_step_t i_decide_step,

    input logic         i_snooped,
    input trk_snooped_t i_snooped_info,

    input logic    i_mem_done,
    input mem_op_e i_mem_done_op,
    input logic    i_mem_done_err,

    input logic i_beat,
    input logic i_beat_index,
    input logic i_beat_dirty,
    input logic i_beat_full,
    input logic i_beat_err,

    input logic      i_ack,
    input logic      i_sent,
    input logic      i_alu_done,
    input logic      i_update_done,
    input logic      i_update_retry,
    input trk_todo_t i_taken,
    input logic      i_retire,

    output logic                    o_active,
    output trk_req_t                o_req,
    output trk_flags_t              o_flags,
    output trk_view_t               o_view,
    output trk_result_t             o_result,
    output trk_action_t             o_action,
    output logic                    o_decide_request,
    output trk_todo_t               o_todo,
    output trk_owed_t               o_owed,
    output logic        [BEATS-1:0] o_beats,
    output logic                    o_idle,
    output logic                    o_ack_last
);

  localparam trk_owed_t OWED_ACK = '{ack: 1'b1, default: 1'b0};
  localparam trk_owed_t OWED_LOOKUP = '{lookup: 1'b1, default: 1'b0};

  logic active_r;
  logic active_nxt;
  logic decide_r;
  logic decide_nxt;
  trk_todo_t todo_r;
  trk_todo_t todo_nxt;
  trk_owed_t owed_r;
  trk_owed_t owed_nxt;
  logic [BEATS-1:0] beats_r;
  logic [BEATS-1:0] beats_nxt;
  trk_result_t result_r;
  trk_result_t result_nxt;
  trk_req_t req_r;
  trk_flags_t flags_r;
  trk_view_t view_r;
  trk_view_t view_nxt;
  trk_action_t action_r;
  trk_action_t action_nxt;

  logic decide_ready;
  logic line_early;
  logic step_valid;
  trk_step_t step;
  logic wdata_complete;
  trk_todo_t todo_set;
  trk_owed_t owed_set;
  trk_owed_t owed_clear;
  logic purge_waiting;

  // Next step from the results. An atomic fetches its line while its operand
  // is still on the way. The decision unit answers a cycle after it picks us,
  // and results that arrive meanwhile ask again.
  assign line_early = owed_r.wdata && flags_r.atomic;
  assign decide_ready = decide_r && !owed_r.lookup && !owed_r.snp && !owed_r.mem &&
      (!owed_r.wdata || line_early) && !owed_r.alu;
  assign step_valid = i_start || i_decide;
  assign step = i_start ? i_start_step : i_decide_step;

  // A read's follow-up after a lost dirty line waits for the CompAck, so the
  // CompAck is then a decision point and never the last thing owed.
  assign purge_waiting = result_r.purge_owed && !result_r.purge_done;

  // Write data beats
  assign beats_nxt = beats_r | (i_beat ? (BEATS'(1) << i_beat_index) : '0);
  assign wdata_complete = i_beat && (beats_nxt == '1);

  // Bit sets
  always_comb begin
    todo_set = step_valid ? step.todo : '0;
    owed_set = step_valid ? step.owed : '0;
    if (i_snooped && i_snooped_info.update) begin
      todo_set.upd = 1'b1;
      owed_set.upd = 1'b1;
    end

    // The filter had no room for the update yet
    if (i_update_retry) begin
      todo_set.upd = 1'b1;
    end

    owed_clear = '0;
    owed_clear.lookup = i_start;
    owed_clear.snp = i_snooped;
    owed_clear.mem = i_mem_done;
    owed_clear.wdata = wdata_complete;
    owed_clear.ack = i_ack;
    owed_clear.sent = i_sent;
    owed_clear.upd = i_update_done;
    owed_clear.alu = i_alu_done;

    todo_nxt = (todo_r & ~i_taken) | todo_set;
    owed_nxt = (owed_r & ~owed_clear) | owed_set;
    decide_nxt = (decide_r && !i_decide) || i_snooped || i_mem_done || wdata_complete ||
        (i_ack && (flags_r.comp_after_ack || purge_waiting)) || i_alu_done;
    active_nxt = active_r && !i_retire;
  end

  // Results
  always_comb begin
    result_nxt = result_r;
    if (i_snooped) begin
      result_nxt.snp_done = result_r.snp_done || !i_snooped_info.stash;
      result_nxt.snp_fwded = i_snooped_info.fwded;
      result_nxt.snp_data = i_snooped_info.data;
      result_nxt.snp_full = i_snooped_info.full;
      result_nxt.snp_dirty = i_snooped_info.dirty;
      result_nxt.snp_kept_dirty = i_snooped_info.kept_dirty;
      result_nxt.snp_err = i_snooped_info.err;
      result_nxt.purge_owed = result_r.purge_owed || i_snooped_info.purge;
      result_nxt.purge_done = result_r.purge_done || action_r.snp_purge;
      if (i_snooped_info.purge) begin
        result_nxt.purge_self = i_snooped_info.purge_self;
      end
    end
    if (i_mem_done) begin
      result_nxt.mem_read_done = result_r.mem_read_done || (i_mem_done_op == MEM_READ_HOME);
      result_nxt.mem_write_done = result_r.mem_write_done ||
          (i_mem_done_op == MEM_WRITE_FULL) || (i_mem_done_op == MEM_WRITE_PTL);
      result_nxt.mem_err = result_r.mem_err || i_mem_done_err;
    end
    if (i_beat) begin
      result_nxt.wdata_dirty = result_r.wdata_dirty || i_beat_dirty;
      result_nxt.wdata_partial = result_r.wdata_partial || !i_beat_full;
      result_nxt.wdata_err   = result_r.wdata_err || i_beat_err;
    end

    // Stash answer and CompAck
    if (i_snooped && i_snooped_info.stash) begin
      result_nxt.stash_done   = 1'b1;
      result_nxt.stash_pulled = i_snooped_info.pulled;
    end
    result_nxt.acked = result_r.acked || i_ack;
    if (wdata_complete) begin
      result_nxt.wdata_done = 1'b1;
    end
    if (i_alu_done) begin
      result_nxt.alu_done = 1'b1;
    end
  end

  // View and message contents
  always_comb begin
    view_nxt = view_r;
    if (i_start) begin
      view_nxt = i_start_view;
    end else if (i_snooped && (i_snooped_info.update || i_snooped_info.purge)) begin
      view_nxt = i_snooped_info.view;
    end

    action_nxt = action_r;
    if (i_start) begin
      action_nxt.grant_resp = step.action.grant_resp;
      action_nxt.grant_err  = step.action.grant_err;
      action_nxt.excl_fail  = step.action.excl_fail;
    end
    if (todo_set.snp) begin
      action_nxt.snp_opcode = step.action.snp_opcode;
      action_nxt.snp_fwd = step.action.snp_fwd;
      action_nxt.snp_purge = step.action.snp_purge;
      action_nxt.purge_self = step.action.purge_self;
    end
    if (todo_set.mem) begin
      action_nxt.mem_op   = step.action.mem_op;
      action_nxt.mem_resp = step.action.mem_resp;
    end
    if (todo_set.rsp) begin
      action_nxt.rsp_opcode = step.action.rsp_opcode;
      action_nxt.rsp_resp = step.action.rsp_resp;
      action_nxt.rsp_err = step.action.rsp_err;
    end
    if (todo_set.dat) begin
      action_nxt.dat_resp = step.action.dat_resp;
      action_nxt.dat_err  = step.action.dat_err;
    end
    if (todo_set.alu) begin
      action_nxt.alu_bad = step.action.alu_bad;
    end
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      decide_r <= 1'b0;
      todo_r   <= '0;
      owed_r   <= '0;
      beats_r  <= '0;
      result_r <= '0;
    end else if (i_alloc) begin
      active_r <= 1'b1;
      decide_r <= 1'b0;
      todo_r   <= '0;
      owed_r   <= OWED_LOOKUP;
      beats_r  <= '0;
      result_r <= '0;
    end else begin
      active_r <= active_nxt;
      decide_r <= decide_nxt;
      todo_r   <= todo_nxt;
      owed_r   <= owed_nxt;
      beats_r  <= beats_nxt;
      result_r <= result_nxt;
    end
  end

  // Request and message contents
  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      req_r   <= i_alloc_req;
      flags_r <= i_alloc_flags;
    end
    view_r   <= view_nxt;
    action_r <= action_nxt;
  end

  assign o_active = active_r;
  assign o_req = req_r;
  assign o_flags = flags_r;
  assign o_view = view_r;
  assign o_result = result_r;
  assign o_action = action_r;
  assign o_decide_request = decide_ready;
  assign o_todo = todo_r;
  assign o_owed = owed_r;
  assign o_beats = beats_r;
  assign o_idle = active_r && !decide_r && (todo_r == '0) && (owed_r == '0);
  assign o_ack_last = active_r && !decide_r && (todo_r == '0) && (owed_r == OWED_ACK) &&
      !flags_r.comp_after_ack && !purge_waiting;

`ifndef SYNTHESIS
  a_alloc_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> !active_r);
  a_retire_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_retire |-> (o_idle || (o_ack_last && i_ack)));
  a_events_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_start || i_snooped || i_mem_done || i_beat || i_ack || i_sent || i_update_done ||
       i_update_retry || i_alu_done) |-> active_r);
  a_start_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> owed_r.lookup);
  a_snooped_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_snooped |-> owed_r.snp);
  a_mem_done_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mem_done |-> owed_r.mem);
  a_sent_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sent |-> owed_r.sent);
  a_update_done_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_update_done |-> owed_r.upd);
  a_update_retry_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_update_retry |-> (owed_r.upd && !todo_r.upd));
  a_alu_done_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alu_done |-> owed_r.alu);
  a_taken_todo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_taken & ~todo_r) == '0);
  a_decide_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_decide |-> decide_ready);
  a_set_not_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (todo_set & todo_r & ~i_taken) == '0);

  // Follow-up after a lost dirty line
  a_purge_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (todo_set.snp && step.action.snp_purge) |-> purge_waiting && !i_start);
  a_purge_read_after_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (todo_set.snp && step.action.snp_purge && (req_kind(req_r.opcode) != KIND_DATALESS)) |->
      result_r.acked);
  a_purge_before_comp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) todo_set.rsp |-> !purge_waiting);
  a_purge_holds_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (todo_set.upd && !(i_snooped && action_r.snp_purge)) |-> !purge_waiting);
  a_purge_after_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_snooped && i_snooped_info.purge) |-> (i_snooped_info.err && i_snooped_info.dirty &&
                                               !action_r.snp_purge && !result_r.purge_owed));
  a_purge_not_retired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire |-> !purge_waiting);
`endif

endmodule

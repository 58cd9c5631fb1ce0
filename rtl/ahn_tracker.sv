// Transaction tracker. Each request ID owns an entry that is created at
// admission, starts its flow when its lookup result arrives, and retires once
// nothing more is owed on the ID. The rules that turn results into work run
// once for all entries on a lookup result and on a snoop summary, and in one
// shared decision unit per group of entries for later steps. Schedulers then
// pick one entry per output per cycle.
module ahn_tracker
  import ahn_pkg::*;
  import ahn_trk_pkg::*;
  import ahn_atomic_pkg::*;
#(
    parameter mem_port_e MEM_PORT = MEM_PORT_MESH
) (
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

    input logic    i_sf_rsp_valid,
    input sf_rsp_t i_sf_rsp,

    output logic    o_update_valid,
    output sf_req_t o_update,
    input  logic    i_update_ready,

    output logic    o_retire_valid,
    output retire_t o_retire,

    output logic      o_snp_job_valid,
    output snp_job_t  o_snp_job,
    input  logic      i_snp_job_ready,
    input  logic      i_snp_done_valid,
    input  snp_done_t i_snp_done,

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

    // RXRSP flit at the input of its link buffer, and the buffer head one
    // cycle later
    input logic      i_rxrsp_port_valid,
    input rsp_flit_t i_rxrsp_port,
    input logic      i_rxrsp_valid,
    input rsp_flit_t i_rxrsp,
    input logic      i_rxdat_valid,
    input dat_flit_t i_rxdat,

    output id_mask_t o_expect_req_data,
    output id_mask_t o_lookup_excl,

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
  localparam int unsigned GROUPS = (ENTRIES + TRK_GROUP - 1) / TRK_GROUP;

  // Synthesis maps one decision unit for all groups, so the groups must be
  // the same size.
  if ((ENTRIES % TRK_GROUP) != 0) begin : g_group_check
    $error("tracker entries must fill whole decision groups");
  end

  // Per-entry state
  logic [ENTRIES-1:0] entry_active;
  logic [ENTRIES-1:0] entry_idle;
  logic [ENTRIES-1:0] entry_ack_last;
  trk_req_t [ENTRIES-1:0] entry_req;
  trk_flags_t [ENTRIES-1:0] entry_flags;
  trk_view_t [ENTRIES-1:0] entry_view;
  trk_result_t [ENTRIES-1:0] entry_result;
  trk_action_t [ENTRIES-1:0] entry_action;
  trk_todo_t [ENTRIES-1:0] entry_todo;
  trk_owed_t [ENTRIES-1:0] entry_owed;
  logic [ENTRIES-1:0][BEATS-1:0] entry_beats;

  // Events per entry
  logic [ENTRIES-1:0] alloc_hit;
  logic [ENTRIES-1:0] start_hit;
  logic [ENTRIES-1:0] update_done_hit;
  logic [ENTRIES-1:0] update_retry_hit;
  logic [ENTRIES-1:0] snooped_hit;
  logic [ENTRIES-1:0] mem_done_hit;
  logic [ENTRIES-1:0] ack_hit;
  logic [ENTRIES-1:0] ack_match;
  id_t ack_id;
  part_t ack_part;
  class_t ack_class;
  logic [ENTRIES-1:0] beat_hit;
  logic [ENTRIES-1:0] sent_hit;
  trk_todo_t taken[ENTRIES];

  // Next steps
  logic [ENTRIES-1:0] decide_request;
  logic [ENTRIES-1:0] decide_hit;
  trk_step_t decide_step[GROUPS];

  // Atomics
  logic [ENTRIES-1:0] alu_request;
  logic [ENTRIES-1:0] alu_line_bad;
  logic [ENTRIES-1:0] alu_taken;
  logic [ENTRIES-1:0] alu_done_hit;
  logic atomic_stat_done;

  // Central rules
  trk_req_t alloc_req;
  trk_flags_t alloc_flags;
  trk_view_t [GROUPS-1:0] start_view;
  trk_step_t [GROUPS-1:0] start_step;
  trk_step_t [GROUPS-1:0] entry_start_step;
  logic first_mem;
  id_t first_id;
  trk_req_t first_req;
  mem_op_e first_op;
  resp_e first_resp;
  logic mem_bypass_open;
  logic excl_pass;
  logic excl_fail;
  trk_snooped_t [GROUPS-1:0] snooped_info;
  logic stash_pulled;
  logic stash_declined;
  flow_stat_t flow_stat_r;

  // Write data beats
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

  assign alloc_flags = trk_flags(alloc_req);

  // Lookup results
  ahn_trk_lookup #(
      .ENTRIES(ENTRIES),
      .GROUP  (TRK_GROUP)
  ) u_lookup (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rsp_valid   (i_sf_rsp_valid),
      .i_rsp         (i_sf_rsp),
      .i_req         (entry_req),
      .o_start       (start_hit),
      .o_update_done (update_done_hit),
      .o_update_retry(update_retry_hit),
      .o_view        (start_view),
      .o_step        (start_step),
      .o_excl_pass   (excl_pass),
      .o_excl_fail   (excl_fail),
      .o_first_mem   (first_mem),
      .o_first_id    (first_id),
      .o_first_req   (first_req),
      .o_first_op    (first_op),
      .o_first_resp  (first_resp)
  );

  // A first memory request that the issue stage takes straight from the
  // lookup never sets its entry's to-do bit
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      entry_start_step[g] = start_step[g];
      entry_start_step[g].todo.mem = start_step[g].todo.mem && !mem_bypass_open;
    end
  end

  // Snoop summaries
  ahn_trk_snooped #(
      .ENTRIES(ENTRIES),
      .GROUP  (TRK_GROUP)
  ) u_snooped (
      .i_done_valid    (i_snp_done_valid),
      .i_done          (i_snp_done),
      .i_req           (entry_req),
      .i_view          (entry_view),
      .i_action        (entry_action),
      .o_hit           (snooped_hit),
      .o_info          (snooped_info),
      .o_stash_pulled  (stash_pulled),
      .o_stash_declined(stash_declined)
  );

  // Flow events. They leave a cycle late from a register, because the
  // exclusive outcome is known only at the end of the lookup cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flow_stat_r <= '0;
    end else begin
      flow_stat_r.excl_pass <= excl_pass;
      flow_stat_r.excl_fail <= excl_fail;
      flow_stat_r.stash_pulled <= stash_pulled;
      flow_stat_r.stash_declined <= stash_declined;
      flow_stat_r.atomic_done <= atomic_stat_done;
    end
  end

  assign o_flow_stat = flow_stat_r;

  // Memory and buffer completions
  assign mem_done_hit = id_onehot(i_mem_done_valid, txn_t'(i_mem_done.id));
  assign sent_hit = id_onehot(
      i_dat_sent_valid && (i_dat_sent.client == CLIENT_W'(DB_CLIENT_TRACKER)), txn_t'(i_dat_sent.id)
  );

  // CompAck and write data
  ahn_trk_rx #(
      .ENTRIES (ENTRIES),
      .MEM_PORT(MEM_PORT)
  ) u_rx (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_rxrsp_port_valid(i_rxrsp_port_valid),
      .i_rxrsp_port      (i_rxrsp_port),
      .i_rxrsp_valid     (i_rxrsp_valid),
      .i_rxrsp           (i_rxrsp),
      .i_rxdat_valid     (i_rxdat_valid),
      .i_rxdat           (i_rxdat),
      .i_active          (entry_active),
      .i_req             (entry_req),
      .i_flags           (entry_flags),
      .i_owed            (entry_owed),
      .i_beats           (entry_beats),
      .o_ack             (ack_hit),
      .o_ack_match       (ack_match),
      .o_ack_id          (ack_id),
      .o_ack_part        (ack_part),
      .o_ack_class       (ack_class),
      .o_beat            (beat_hit),
      .o_beat_index      (beat_index),
      .o_beat_dirty      (beat_dirty),
      .o_beat_full       (beat_full),
      .o_beat_err        (beat_err),
      .o_expect_req_data (o_expect_req_data),
      .o_expect_operand  (o_expect_operand),
      .o_err             (o_err)
  );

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
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_alloc         (alloc_hit[n]),
        .i_alloc_req     (alloc_req),
        .i_alloc_flags   (alloc_flags),
        .i_start         (start_hit[n]),
        .i_start_view    (start_view[n/TRK_GROUP]),
        .i_start_step    (entry_start_step[n/TRK_GROUP]),
        .i_decide        (decide_hit[n]),
        .i_decide_step   (decide_step[n/TRK_GROUP]),
        .i_snooped       (snooped_hit[n]),
        .i_snooped_info  (snooped_info[n/TRK_GROUP]),
        .i_mem_done      (mem_done_hit[n]),
        .i_mem_done_op   (i_mem_done.op),
        .i_mem_done_err  (i_mem_done.err),
        .i_beat          (beat_hit[n]),
        .i_beat_index    (beat_index),
        .i_beat_dirty    (beat_dirty),
        .i_beat_full     (beat_full),
        .i_beat_err      (beat_err),
        .i_ack           (ack_hit[n]),
        .i_sent          (sent_hit[n]),
        .i_alu_done      (alu_done_hit[n]),
        .i_update_done   (update_done_hit[n]),
        .i_update_retry  (update_retry_hit[n]),
        .i_taken         (taken[n]),
        .i_retire        (retire_grant[n]),
        .o_active        (entry_active[n]),
        .o_req           (entry_req[n]),
        .o_flags         (entry_flags[n]),
        .o_view          (entry_view[n]),
        .o_result        (entry_result[n]),
        .o_action        (entry_action[n]),
        .o_decide_request(decide_request[n]),
        .o_todo          (entry_todo[n]),
        .o_owed          (entry_owed[n]),
        .o_beats         (entry_beats[n]),
        .o_idle          (entry_idle[n]),
        .o_ack_last      (entry_ack_last[n])
    );

    assign alu_request[n]  = entry_todo[n].alu;
    assign alu_line_bad[n] = entry_action[n].alu_bad;
  end

  // Decision units, one per scheduler group
  for (genvar g = 0; g < GROUPS; g++) begin : g_decide
    localparam int unsigned FIRST = g * TRK_GROUP;
    localparam int unsigned SIZE = ((ENTRIES - FIRST) < TRK_GROUP) ? (ENTRIES - FIRST) : TRK_GROUP;

    trk_req_t [SIZE-1:0] group_req;
    trk_view_t [SIZE-1:0] group_view;
    trk_result_t [SIZE-1:0] group_result;
    trk_action_t [SIZE-1:0] group_action;

    for (genvar i = 0; i < SIZE; i++) begin : g_member
      assign group_req[i] = entry_req[FIRST+i];
      assign group_view[i] = entry_view[FIRST+i];
      assign group_result[i] = entry_result[FIRST+i];
      assign group_action[i] = entry_action[FIRST+i];
    end

    ahn_trk_decide #(
        .SIZE(SIZE)
    ) u_decide (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_request(decide_request[FIRST+:SIZE]),
        .i_req    (group_req),
        .i_view   (group_view),
        .i_result (group_result),
        .i_action (group_action),
        .o_decide (decide_hit[FIRST+:SIZE]),
        .o_step   (decide_step[g])
    );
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
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_home_nid       (i_home_nid),
      .i_todo           (entry_todo),
      .i_req            (entry_req),
      .i_view           (entry_view),
      .i_action         (entry_action),
      .o_rsp_taken      (rsp_taken),
      .o_dat_taken      (dat_taken),
      .o_snp_taken      (snp_taken),
      .o_mem_taken      (mem_taken),
      .o_upd_taken      (upd_taken),
      .o_rsp_valid      (o_rsp_valid),
      .o_rsp            (o_rsp),
      .i_rsp_ready      (i_rsp_ready),
      .o_dat_send_valid (o_dat_send_valid),
      .o_dat_send       (o_dat_send),
      .i_dat_send_ready (i_dat_send_ready),
      .o_snp_job_valid  (o_snp_job_valid),
      .o_snp_job        (o_snp_job),
      .i_snp_job_ready  (i_snp_job_ready),
      .o_mem_req_valid  (o_mem_req_valid),
      .o_mem_req        (o_mem_req),
      .i_mem_req_ready  (i_mem_req_ready),
      .i_first_mem      (first_mem),
      .i_first_id       (first_id),
      .i_first_req      (first_req),
      .i_first_op       (first_op),
      .i_first_resp     (first_resp),
      .o_mem_bypass_open(mem_bypass_open),
      .o_update_valid   (o_update_valid),
      .o_update         (o_update),
      .i_update_ready   (i_update_ready)
  );

  // Retire
  ahn_trk_retire #(
      .ENTRIES(ENTRIES)
  ) u_retire (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_idle        (entry_idle),
      .i_ack_last    (entry_ack_last),
      .i_ack         (ack_hit),
      .i_ack_match   (ack_match),
      .i_ack_id      (ack_id),
      .i_ack_part    (ack_part),
      .i_ack_class   (ack_class),
      .i_req         (entry_req),
      .o_grant       (retire_grant),
      .o_retire_valid(o_retire_valid),
      .o_retire      (o_retire)
  );

  // Exclusive CleanUnique per ID, for the filter's lookup
  always_comb begin
    o_lookup_excl = '0;
    for (int n = 0; n < ENTRIES; n++) begin
      o_lookup_excl[n] = entry_req[n].excl && (entry_req[n].opcode == REQ_CLEAN_UNIQUE);
    end
  end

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
  // Memory has not seen a request that still waits in the issue register, so
  // its ID has nothing answered yet and cannot retire
  a_mem_req_not_retired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_req_valid && o_retire_valid |-> (o_retire.id != o_mem_req.id));
  a_no_double_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_retire_valid |-> ((retire_grant & retired_r) == '0));
`endif

endmodule

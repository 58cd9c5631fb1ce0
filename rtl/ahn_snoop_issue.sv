// Snoop sender. Jobs from the tracker and from back-invalidation are taken
// round robin, those with a target into a short queue, and the head job sends
// one snoop flit per cycle, the forwarding or stash snoop first and then the
// other targets from the lowest requester up. Every accepted job is shown on
// o_open_valid in the cycle it is taken, so the collector can open its ID,
// and the snoops not yet sent are shown so that it can refuse early answers.
module ahn_snoop_issue
  import ahn_pkg::*;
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

    // Job taken this cycle
    output logic     o_open_valid,
    output snp_job_t o_open_job,

    // Snoops not yet sent: every target of a queued job, and the targets
    // left in the job being sent
    output id_mask_t o_queued,
    output logic     o_issue_valid,
    output id_t      o_issue_id,
    output rn_mask_t o_issue_unsent,

    // TXSNP
    output logic      o_snp_valid,
    output snp_flit_t o_snp,
    input  logic      i_snp_ready
);

  localparam int unsigned JOB_DEPTH = 2;

  typedef enum logic {
    SRC_TRACKER = 1'b0,
    SRC_BINV    = 1'b1
  } job_source_e;

  function automatic rn_mask_t rn_onehot(input rn_t rn);
    rn_onehot = '0;
    rn_onehot[rn] = 1'b1;
  endfunction

  // Job intake

  job_source_e                           source_pointer_r;
  job_source_e                           source;
  logic                                  job_push;
  logic                                  job_store;
  snp_job_t                              job_in;
  logic                                  job_pop;
  snp_job_t                              job_head;
  logic                                  job_empty;
  logic                                  job_full;
  logic        [$clog2(JOB_DEPTH+1)-1:0] job_count;

  always_comb begin
    if (i_trk_job_valid && i_binv_job_valid) begin
      source = source_pointer_r;
    end else if (i_binv_job_valid) begin
      source = SRC_BINV;
    end else begin
      source = SRC_TRACKER;
    end
  end

  // The readies repeat the source choice apart from the job mux, so that the
  // tracker's ready does not wait for the buffer tree of the mux select.
  assign o_trk_job_ready = i_trk_job_valid && !job_full &&
      !(i_binv_job_valid && (source_pointer_r == SRC_BINV));
  assign o_binv_job_ready = i_binv_job_valid && !job_full &&
      ((source_pointer_r == SRC_BINV) || !i_trk_job_valid);
  assign job_push = o_trk_job_ready || o_binv_job_ready;
  assign job_in = (source == SRC_BINV) ? i_binv_job : i_trk_job;

  // A job with no target sends nothing, so it only opens its ID. Queued, it
  // could be done and its ID reused before it leaves the queue.
  assign job_store = job_push && ((job_in.targets |
      (rn_mask_t'(job_in.fwd_valid) << job_in.fwd_rn) |
      (rn_mask_t'(job_in.stash_valid) << job_in.stash_rn)) != '0);

  assign o_open_valid = job_push;
  assign o_open_job = job_in;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      source_pointer_r <= SRC_TRACKER;
    end else if (job_push) begin
      source_pointer_r <= (source == SRC_TRACKER) ? SRC_BINV : SRC_TRACKER;
    end
  end

  ahn_fifo #(
      .WIDTH($bits(snp_job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (job_store),
      .i_data (job_in),
      .i_pop  (job_pop),
      .o_data (job_head),
      .o_empty(job_empty),
      .o_full (job_full),
      .o_count(job_count)
  );

  // IDs in the queue
  id_mask_t queued_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queued_r <= '0;
    end else begin
      for (int id = 0; id < NUM_ID; id++) begin
        if (job_store && (job_in.id == id_t'(id))) begin
          queued_r[id] <= 1'b1;
        end else if (job_pop && (job_head.id == id_t'(id))) begin
          queued_r[id] <= 1'b0;
        end
      end
    end
  end

  assign o_queued = queued_r;

  // Snoop issue

  logic     issue_valid_r;
  /* verilator lint_off UNUSEDSIGNAL */  // targets and fwd_valid live on in issue_left_r and issue_fwd_r
  snp_job_t issue_job_r;
  /* verilator lint_on UNUSEDSIGNAL */
  rn_mask_t issue_left_r;
  logic     issue_fwd_r;
  logic     issue_stash_r;
  logic     issue_first;
  rn_mask_t issue_lowest;
  rn_t      issue_rn;
  logic     issue_fire;
  logic     issue_last;
  rn_mask_t head_first;
  rn_mask_t head_plain;

  assign issue_lowest = issue_left_r & (~issue_left_r + 1'b1);

  always_comb begin
    issue_rn = '0;
    for (int rn = 0; rn < NUM_RN; rn++) begin
      if (issue_lowest[rn]) begin
        issue_rn = rn_t'(rn);
      end
    end
    if (issue_fwd_r) begin
      issue_rn = issue_job_r.fwd_rn;
    end else if (issue_stash_r) begin
      issue_rn = issue_job_r.stash_rn;
    end
  end

  assign issue_first = issue_fwd_r || issue_stash_r;
  assign issue_fire = issue_valid_r && i_snp_ready;
  assign issue_last = issue_first ? (issue_left_r == '0) : (issue_left_r == issue_lowest);

  // The next job loads as the last snoop of the current one leaves
  assign job_pop = !job_empty && (!issue_valid_r || (issue_fire && issue_last));
  assign head_first = (job_head.fwd_valid ? rn_onehot(
      job_head.fwd_rn
  ) : '0) | (job_head.stash_valid ? rn_onehot(
      job_head.stash_rn
  ) : '0);
  assign head_plain = job_head.targets & ~head_first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_valid_r <= 1'b0;
    end else if (job_pop) begin
      issue_valid_r <= 1'b1;
    end else if (issue_fire && issue_last) begin
      issue_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_pop) begin
      issue_job_r   <= job_head;
      issue_left_r  <= head_plain;
      issue_fwd_r   <= job_head.fwd_valid;
      issue_stash_r <= job_head.stash_valid;
    end else if (issue_fire) begin
      if (issue_fwd_r) begin
        issue_fwd_r <= 1'b0;
      end else if (issue_stash_r) begin
        issue_stash_r <= 1'b0;
      end else begin
        issue_left_r <= issue_left_r & ~issue_lowest;
      end
    end
  end

  assign o_snp_valid = issue_valid_r;
  assign o_issue_valid = issue_valid_r;
  assign o_issue_id = issue_job_r.id;
  assign o_issue_unsent = issue_left_r | (rn_mask_t'(issue_fwd_r) << issue_job_r.fwd_rn) |
      (rn_mask_t'(issue_stash_r) << issue_job_r.stash_rn);

  always_comb begin
    o_snp.qos = issue_job_r.qos;
    o_snp.tgt_id = i_rn_base + node_t'(issue_rn);
    o_snp.src_id = i_home_nid;
    o_snp.txn_id = txn_t'(issue_job_r.id);
    o_snp.addr = issue_job_r.line;
    o_snp.do_not_go_to_sd = issue_job_r.do_not_go_to_sd;
    o_snp.ret_to_src = issue_job_r.ret_to_src;
    if (issue_fwd_r) begin
      o_snp.opcode = issue_job_r.fwd_opcode;
      o_snp.fwd_nid = issue_job_r.fwd_nid;
      o_snp.fwd_txn_id = issue_job_r.fwd_txn_id;
    end else if (issue_stash_r) begin
      o_snp.opcode = issue_job_r.stash_opcode;
      o_snp.fwd_nid = '0;
      o_snp.fwd_txn_id = '0;
    end else begin
      o_snp.opcode = issue_job_r.opcode;
      o_snp.fwd_nid = '0;
      o_snp.fwd_txn_id = '0;
    end
  end

`ifndef SYNTHESIS
  a_trk_job_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_trk_job_valid && !o_trk_job_ready |=> i_trk_job_valid && $stable(
      i_trk_job
  ));
  a_binv_job_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_binv_job_valid && !o_binv_job_ready |=> i_binv_job_valid && $stable(
      i_binv_job
  ));
  a_ready_matches_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_trk_job_ready == (i_trk_job_valid && (source == SRC_TRACKER) && !job_full)) &&
    (o_binv_job_ready == (i_binv_job_valid && (source == SRC_BINV) && !job_full)));
  a_one_job_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_trk_job_ready && o_binv_job_ready));
  a_job_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(job_count) <= JOB_DEPTH);
  a_snp_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_snp_valid && !i_snp_ready |=> o_snp_valid && $stable(
      o_snp
  ));
  a_lowest_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(issue_lowest));
  a_queued_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(queued_r) == 32'(job_count));
  a_head_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !job_empty |-> queued_r[job_head.id]);
  a_push_not_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_store |-> !queued_r[job_in.id]);
  a_head_has_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !job_empty |-> ((job_head.targets | head_first) != '0));
`endif

endmodule

// Snoop engine at three IDs and three requesters, started from reset
module ahn_snoop_formal
  import ahn_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    input node_t     i_home_nid,
    input node_t     i_rn_base,
    input logic      i_trk_job_valid,
    input snp_job_t  i_trk_job,
    input logic      i_binv_job_valid,
    input snp_job_t  i_binv_job,
    input logic      i_snp_ready,
    input logic      i_rxrsp_valid,
    input rsp_flit_t i_rxrsp,
    input logic      i_rxdat_valid,
    input dat_flit_t i_rxdat
);

  logic started = 1'b0;
  node_t rn_base_r;

  logic trk_job_ready;
  logic binv_job_ready;
  logic done_valid;
  snp_done_t done;
  logic snp_valid;
  snp_flit_t snp;

  always_ff @(posedge i_clk) begin
    started   <= 1'b1;
    rn_base_r <= i_rn_base;
  end

  // Jobs take a free ID, and a stash target is one of the targets of a job
  // without a forward
  function automatic logic job_ok(input snp_job_t job);
    job_ok = (32'(job.id) < NUM_ID) &&
        (!u_snoop.count_open_r[job.id] || (done_valid && (done.id == job.id))) &&
        (!job.fwd_valid || (32'(job.fwd_rn) < NUM_RN)) &&
        (!job.stash_valid || ((32'(job.stash_rn) < NUM_RN) && job.targets[job.stash_rn] &&
                              !job.fwd_valid));
  endfunction

  always_comb begin
    if (!started) begin
      assume (!i_rst_n);
    end else begin
      assume (i_rn_base == rn_base_r);
    end
    if (trk_job_ready) begin
      assume (job_ok(i_trk_job));
    end
    if (binv_job_ready) begin
      assume (job_ok(i_binv_job));
    end
`ifndef AHN_FORMAL_ANY_DATA_ID
    assume (!(u_snoop.count_dat && i_rxdat.data_id[1]));
`endif
`ifndef AHN_FORMAL_TWO_ANSWERS
    assume (!(u_snoop.count_rsp && u_snoop.count_dat && (i_rxrsp.txn_id == i_rxdat.txn_id) &&
              (i_rxrsp.src_id == i_rxdat.src_id)));
`endif
  end

  // Invariants for the induction step
  // The engine sees a response one cycle after the ports, so the answers
  // still in its response registers are remembered here. The two bounded
  // searches run without them.
`ifndef AHN_FORMAL_SEARCH
  localparam int unsigned JOB_DEPTH = 2;

  function automatic rn_mask_t send_set(input snp_job_t job);
    send_set = job.targets | (job.fwd_valid ? (rn_mask_t'(1) << job.fwd_rn) : '0) |
        (job.stash_valid ? (rn_mask_t'(1) << job.stash_rn) : '0);
  endfunction

  logic rsp_counted_r;
  logic dat_first_r;
  logic dat_second_r;
  rn_mask_t [NUM_ID-1:0] first_in_flight;
  rn_mask_t [NUM_ID-1:0] second_in_flight;
  rn_mask_t issue_left;
  snp_job_t queued[JOB_DEPTH];
  logic [JOB_DEPTH-1:0] queued_valid;
  logic [JOB_DEPTH-1:0] stored_valid;
  id_mask_t stored_ids;
  id_mask_t opening;
  snp_job_t last_pushed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_counted_r <= 1'b0;
      dat_first_r   <= 1'b0;
      dat_second_r  <= 1'b0;
    end else begin
      rsp_counted_r <= u_snoop.count_rsp_first;
      dat_first_r   <= u_snoop.count_dat_first;
      dat_second_r  <= u_snoop.count_dat_second;
    end
  end

  always_comb begin
    for (int id = 0; id < NUM_ID; id++) begin
      first_in_flight[id]  = '0;
      second_in_flight[id] = '0;
      if (rsp_counted_r && (u_snoop.rsp_r.id == id_t'(id))) begin
        first_in_flight[id] |= rn_mask_t'(1) << u_snoop.rsp_r.rn;
      end
      if (dat_first_r && (u_snoop.dat_r.id == id_t'(id))) begin
        first_in_flight[id] |= rn_mask_t'(1) << u_snoop.dat_r.rn;
      end
      if (dat_second_r && (u_snoop.dat_r.id == id_t'(id))) begin
        second_in_flight[id] |= rn_mask_t'(1) << u_snoop.dat_r.rn;
      end
    end
    issue_left = u_snoop.u_issue.issue_left_r |
        (u_snoop.u_issue.issue_fwd_r ? (rn_mask_t'(1) << u_snoop.u_issue.issue_job_r.fwd_rn) : '0) |
        (u_snoop.u_issue.issue_stash_r ? (rn_mask_t'(1) << u_snoop.u_issue.issue_job_r.stash_rn) : '0);
    stored_ids = '0;
    for (int i = 0; i < JOB_DEPTH; i++) begin
      queued[i] = snp_job_t'(u_snoop.u_issue.u_job_fifo.storage_r[u_snoop.u_issue.u_job_fifo.read_ptr_r^1'(i)]);
      stored_valid[i] = (32'(u_snoop.u_issue.u_job_fifo.count_r) > i);
      queued_valid[i] = stored_valid[i];
      if (stored_valid[i]) begin
        stored_ids[queued[i].id] = 1'b1;
      end
    end
    last_pushed = snp_job_t'(u_snoop.u_issue.u_job_fifo.storage_r[u_snoop.u_issue.u_job_fifo.write_ptr_r^1'b1]);
    opening = '0;
    if (u_snoop.open_valid_r) begin
      opening[u_snoop.open_r.id] = 1'b1;
    end
  end

  always_comb begin
    if (started) begin
      // Job queue and the snoop being sent
      assert (32'(u_snoop.u_issue.u_job_fifo.count_r) <= JOB_DEPTH);
      assert (u_snoop.u_issue.u_job_fifo.write_ptr_r ==
              (u_snoop.u_issue.u_job_fifo.read_ptr_r ^ u_snoop.u_issue.u_job_fifo.count_r[0]));
      // The job being opened is the one taken last, and its ID is queued
      assert (u_snoop.u_issue.queued_r == stored_ids);
      for (int i = 0; i < JOB_DEPTH; i++) begin
        if (stored_valid[i]) begin
          assert (send_set(queued[i]) != '0);
          assert (32'(queued[i].id) < NUM_ID);
          assert (u_snoop.active_r[queued[i].id] || opening[queued[i].id]);
        end
      end
      if (stored_valid[0] && stored_valid[1]) begin
        assert (queued[0].id != queued[1].id);
      end
      if (u_snoop.open_valid_r && (u_snoop.open_r.targets != '0)) begin
        assert (u_snoop.u_issue.u_job_fifo.count_r != '0);
        assert (last_pushed.id == u_snoop.open_r.id);
        assert (send_set(last_pushed) == u_snoop.open_r.targets);
      end
      if (u_snoop.open_valid_r) begin
        assert (32'(u_snoop.open_r.id) < NUM_ID);
        assert (!u_snoop.active_r[u_snoop.open_r.id]);
        assert (u_snoop.count_open_r[u_snoop.open_r.id]);
        assert (u_snoop.count_targets_r[u_snoop.open_r.id] == u_snoop.open_r.targets);
        assert (u_snoop.count_snooped_r[u_snoop.open_r.id] == '0);
        assert (u_snoop.count_answered_r[u_snoop.open_r.id] == '0);
        assert (u_snoop.count_half_r[u_snoop.open_r.id] == '0);
        assert (u_snoop.count_holders_r[u_snoop.open_r.id] == '0);
        assert (u_snoop.count_idle_r[u_snoop.open_r.id] == '0);
        assert (!(done_valid && (done.id == u_snoop.open_r.id)));
      end
      for (int i = 0; i < JOB_DEPTH; i++) begin
        if (queued_valid[i]) begin
          assert (u_snoop.count_targets_r[queued[i].id] == send_set(queued[i]));
          assert (u_snoop.count_snooped_r[queued[i].id] == '0);
          assert (!queued[i].fwd_valid || (32'(queued[i].fwd_rn) < NUM_RN));
          assert (!queued[i].stash_valid || ((32'(queued[i].stash_rn) < NUM_RN) &&
                                             !queued[i].fwd_valid &&
                                             queued[i].targets[queued[i].stash_rn]));
          assert (!u_snoop.u_issue.issue_valid_r || (queued[i].id != u_snoop.u_issue.issue_job_r.id));
        end
      end
      if (u_snoop.u_issue.issue_valid_r) begin
        assert (32'(u_snoop.u_issue.issue_job_r.id) < NUM_ID);
        assert (u_snoop.active_r[u_snoop.u_issue.issue_job_r.id]);
        assert (issue_left != '0);
        assert ((issue_left & ~u_snoop.count_targets_r[u_snoop.u_issue.issue_job_r.id]) == '0);
        assert (u_snoop.count_snooped_r[u_snoop.u_issue.issue_job_r.id] ==
                (u_snoop.count_targets_r[u_snoop.u_issue.issue_job_r.id] & ~issue_left));
        if (u_snoop.u_issue.issue_fwd_r) begin
          assert (32'(u_snoop.u_issue.issue_job_r.fwd_rn) < NUM_RN);
          assert (!u_snoop.u_issue.issue_left_r[u_snoop.u_issue.issue_job_r.fwd_rn]);
          assert (!u_snoop.u_issue.issue_stash_r);
        end
        if (u_snoop.u_issue.issue_stash_r) begin
          assert (32'(u_snoop.u_issue.issue_job_r.stash_rn) < NUM_RN);
          assert (!u_snoop.u_issue.issue_left_r[u_snoop.u_issue.issue_job_r.stash_rn]);
        end
      end

      // Responses in the capture registers
      if (rsp_counted_r) begin
        assert (u_snoop.rsp_match);
      end else begin
        assert (!u_snoop.rsp_match);
      end
      if (dat_first_r) begin
        assert (u_snoop.dat_first);
      end else begin
        assert (!u_snoop.dat_first);
      end
      if (dat_second_r) begin
        assert (u_snoop.dat_second);
      end else begin
        assert (!u_snoop.dat_second);
      end
      assert (!(dat_first_r && dat_second_r));
      if (dat_first_r) begin
        assert (u_snoop.dat_r.beat == u_snoop.count_half_beat_r[u_snoop.dat_r.id][u_snoop.dat_r.rn]);
      end

      // Collection state of every ID
      for (int id = 0; id < NUM_ID; id++) begin
        assert (u_snoop.count_open_r[id] ==
                (u_snoop.active_r[id] || opening[id] || (done_valid && (done.id == id_t'(id)))));
        if (u_snoop.active_r[id] && !u_snoop.u_issue.queued_r[id] &&
            !(u_snoop.u_issue.issue_valid_r && (u_snoop.u_issue.issue_job_r.id == id_t'(id)))) begin
          assert (u_snoop.count_snooped_r[id] == u_snoop.count_targets_r[id]);
        end
        for (int rn = 0; rn < NUM_RN; rn++) begin
          if (u_snoop.owing_r[id][rn]) begin
            assert (u_snoop.owed_beat_r[id][rn] != u_snoop.count_half_beat_r[id][rn]);
          end
        end
        assert (!(u_snoop.active_r[id] && done_valid && (done.id == id_t'(id))));
        assert ((u_snoop.count_answered_r[id] & ~u_snoop.count_targets_r[id]) == '0);
        assert ((u_snoop.count_half_r[id] & ~u_snoop.count_targets_r[id]) == '0);
        assert ((u_snoop.count_half_r[id] & u_snoop.count_answered_r[id]) == '0);
        assert ((u_snoop.count_holders_r[id] &
                 ~(u_snoop.count_answered_r[id] | u_snoop.count_half_r[id])) == '0);
        assert ((first_in_flight[id] &
                 ~(u_snoop.count_answered_r[id] | u_snoop.count_half_r[id])) == '0);
        assert ((second_in_flight[id] & ~u_snoop.count_answered_r[id]) == '0);
        assert ((u_snoop.count_snooped_r[id] & ~u_snoop.count_targets_r[id]) == '0);
        assert (((u_snoop.count_answered_r[id] | u_snoop.count_half_r[id]) &
                 ~u_snoop.count_snooped_r[id]) == '0);
        assert (u_snoop.count_idle_r[id] <= 2'd2);
        if (u_snoop.active_r[id]) begin
          assert (u_snoop.pending_r[id] ==
                  ((u_snoop.count_targets_r[id] & ~u_snoop.count_answered_r[id] &
                    ~u_snoop.count_half_r[id]) | first_in_flight[id]));
          assert (u_snoop.owing_r[id] ==
                  ((u_snoop.count_half_r[id] & ~first_in_flight[id]) | second_in_flight[id]));
          assert (u_snoop.summary_r[id].id == id_t'(id));
          assert (u_snoop.summary_r[id].holders ==
                  (u_snoop.count_holders_r[id] & ~first_in_flight[id]));
          assert (u_snoop.complete_r[id] ==
                  ((u_snoop.pending_r[id] == '0) && (u_snoop.owing_r[id] == '0)));
          if (!u_snoop.count_complete[id] || ((first_in_flight[id] | second_in_flight[id]) != '0)) begin
            assert (u_snoop.count_idle_r[id] == '0);
          end
          if (u_snoop.complete_r[id] && !done_valid) begin
            assert (u_snoop.count_idle_r[id] <= 2'd1);
          end
        end else begin
          assert (!u_snoop.complete_r[id]);
          assert (first_in_flight[id] == '0);
          assert (second_in_flight[id] == '0);
        end
      end
      if (done_valid) begin
        assert (32'(done.id) < NUM_ID);
        assert (u_snoop.count_complete[done.id]);
        assert (u_snoop.count_snooped_r[done.id] == u_snoop.count_targets_r[done.id]);
        assert (done.holders == u_snoop.count_holders_r[done.id]);
      end
    end
  end

`endif

  ahn_snoop u_snoop (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_home_nid       (i_home_nid),
      .i_rn_base        (i_rn_base),
      .i_trk_job_valid  (i_trk_job_valid),
      .i_trk_job        (i_trk_job),
      .o_trk_job_ready  (trk_job_ready),
      .i_binv_job_valid (i_binv_job_valid),
      .i_binv_job       (i_binv_job),
      .o_binv_job_ready (binv_job_ready),
      .o_done_valid     (done_valid),
      .o_done           (done),
      .o_snp_valid      (snp_valid),
      .o_snp            (snp),
      .i_snp_ready      (i_snp_ready),
      .i_rxrsp_valid    (i_rxrsp_valid),
      .i_rxrsp          (i_rxrsp),
      .i_rxdat_valid    (i_rxdat_valid),
      .i_rxdat          (i_rxdat),
      .o_expect_snp_data(),
      .o_err            ()
  );

endmodule

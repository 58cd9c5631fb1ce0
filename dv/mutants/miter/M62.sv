// Retry queues and credit arbiter of the ingress and their M62 copies side by side from reset
module ahn_miter_m62
  import ahn_pkg::*;
  import ahn_ingress_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic         [NUM_CLASS-1:0] i_push        [NUM_RN],
    input part_t                        i_push_part,
    input part_mask_t                   i_quota_ok    [NUM_CLASS],
    input part_mask_t                   i_admissible  [NUM_CLASS],
    input part_mask_t                   i_admissible_after[NUM_CLASS],
    input logic                         i_head_alloc,
    input logic                         i_enable,
    input logic [NUM_CLASS-1:0][3:0]    i_class_weight,
    input logic [7:0]                   i_class_age_limit
);

  // Queue outputs and removes of each copy
  retry_count_t gold_count [NUM_CLASS][NUM_RN];
  retry_count_t gate_count [NUM_CLASS][NUM_RN];
  retry_cand_t  gold_first [NUM_CLASS][NUM_RN];
  retry_cand_t  gate_first [NUM_CLASS][NUM_RN];
  retry_cand_t  gold_second[NUM_CLASS][NUM_RN];
  retry_cand_t  gate_second[NUM_CLASS][NUM_RN];
  retry_idx_t   gold_cand_idx[NUM_CLASS][NUM_RN];
  retry_idx_t   gate_cand_idx[NUM_CLASS][NUM_RN];

  // Arbiter outputs of each copy
  logic         gold_grant;
  logic         gate_grant;
  class_t       gold_grant_class;
  class_t       gate_grant_class;
  rn_t          gold_grant_rn;
  rn_t          gate_grant_rn;
  retry_idx_t   gold_grant_idx;
  retry_idx_t   gate_grant_idx;
  part_t        gold_grant_part;
  part_t        gate_grant_part;

  logic         started_r = 1'b0;

  // Queues wired as in the ingress, the push free but never into a full queue
  for (genvar c = 0; c < NUM_CLASS; c++) begin : g_class
    for (genvar r = 0; r < NUM_RN; r++) begin : g_rn
      ahn_retry_queue u_gold (
          .i_clk       (i_clk),
          .i_rst_n     (i_rst_n),
          .i_push      (i_push[r][c]),
          .i_push_part (i_push_part),
          .i_remove    (gold_grant && (gold_grant_class == class_t'(c)) && (gold_grant_rn == rn_t'(r))),
          .i_remove_idx(gold_cand_idx[c][r]),
          .i_admissible(i_quota_ok[c]),
          .o_count     (gold_count[c][r]),
          .o_first     (gold_first[c][r]),
          .o_second    (gold_second[c][r])
      );

      gate_ahn_retry_queue u_gate (
          .i_clk       (i_clk),
          .i_rst_n     (i_rst_n),
          .i_push      (i_push[r][c]),
          .i_push_part (i_push_part),
          .i_remove    (gate_grant && (gate_grant_class == class_t'(c)) && (gate_grant_rn == rn_t'(r))),
          .i_remove_idx(gate_cand_idx[c][r]),
          .i_admissible(i_quota_ok[c]),
          .o_count     (gate_count[c][r]),
          .o_first     (gate_first[c][r]),
          .o_second    (gate_second[c][r])
      );
    end
  end

  ahn_credit_arb u_gold_arb (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_first           (gold_first),
      .i_second          (gold_second),
      .i_admissible      (i_admissible),
      .i_admissible_after(i_admissible_after),
      .i_head_alloc      (i_head_alloc),
      .i_enable          (i_enable),
      .i_class_weight    (i_class_weight),
      .i_class_age_limit (i_class_age_limit),
      .o_grant_valid     (gold_grant),
      .o_grant_class     (gold_grant_class),
      .o_grant_rn        (gold_grant_rn),
      .o_grant_idx       (gold_grant_idx),
      .o_cand_idx        (gold_cand_idx),
      .o_grant_part      (gold_grant_part)
  );

  gate_ahn_credit_arb u_gate_arb (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_first           (gate_first),
      .i_second          (gate_second),
      .i_admissible      (i_admissible),
      .i_admissible_after(i_admissible_after),
      .i_head_alloc      (i_head_alloc),
      .i_enable          (i_enable),
      .i_class_weight    (i_class_weight),
      .i_class_age_limit (i_class_age_limit),
      .o_grant_valid     (gate_grant),
      .o_grant_class     (gate_grant_class),
      .o_grant_rn        (gate_grant_rn),
      .o_grant_idx       (gate_grant_idx),
      .o_cand_idx        (gate_cand_idx),
      .o_grant_part      (gate_grant_part)
  );

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Reset in the first cycle, both copies powered up alike
  // The offers of the reset cycle come from the state before it, and slots
  // and the fields of the registered offers are not reset at all.
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
      assume (u_gold_arb.last_queue_r == u_gate_arb.last_queue_r);
      assume (u_gold_arb.precede_r == u_gate_arb.precede_r);
      assume (u_gold_arb.class_state_r == u_gate_arb.class_state_r);
      assume (u_gold_arb.offered_r == u_gate_arb.offered_r);
      assume (u_gold_arb.weight_r == u_gate_arb.weight_r);
      assume (u_gold_arb.age_limit_r == u_gate_arb.age_limit_r);
      assume (u_gold_arb.class_winner_r == u_gate_arb.class_winner_r);
      assume (u_gold_arb.class_winner_rn_r == u_gate_arb.class_winner_rn_r);
      assume (u_gold_arb.class_winner_idx_r == u_gate_arb.class_winner_idx_r);
      assume (u_gold_arb.class_winner_part_r == u_gate_arb.class_winner_part_r);
      for (int c = 0; c < NUM_CLASS; c++) begin
        for (int r = 0; r < NUM_RN; r++) begin
          assume (u_gold_arb.kept_r[c][r] == u_gate_arb.kept_r[c][r]);
          assume (u_gold_arb.patched_r[c][r] == u_gate_arb.patched_r[c][r]);
        end
      end
    end
  end

  for (genvar c = 0; c < NUM_CLASS; c++) begin : g_power_up
    for (genvar r = 0; r < NUM_RN; r++) begin : g_rn
      always_comb begin
        if (!started_r) begin
          assume (g_class[c].g_rn[r].u_gold.part_r == g_class[c].g_rn[r].u_gate.part_r);
          assume (g_class[c].g_rn[r].u_gold.count_r == g_class[c].g_rn[r].u_gate.count_r);
          assume (g_class[c].g_rn[r].u_gold.bypass_r == g_class[c].g_rn[r].u_gate.bypass_r);
        end
      end
    end
  end

  // Pushes as the ingress makes them, and none in reset
  always_comb begin
    for (int c = 0; c < NUM_CLASS; c++) begin
      for (int r = 0; r < NUM_RN; r++) begin
        if (!i_rst_n || (gold_count[c][r] == retry_count_t'(RETRY_DEPTH))) begin
          assume (!i_push[r][c]);
        end
      end
    end
  end

  // State of the two copies
  // Slots past the count of waiting retries and the part_id of an offer that
  // is not valid may differ. Every offer the arbiter holds lies below its
  // queue's count, which keeps a remove in range, and the winner registered
  // for each class is one requester's valid offer with its index and
  // partition. These are proved with the outputs and carry the induction.
  function automatic logic same_offer(input retry_cand_t gold, input retry_cand_t gate);
    same_offer = (gold.valid == gate.valid) && (gold.stays == gate.stays) && (gold.idx == gate.idx) &&
                 (!gold.valid || (gold.part_id == gate.part_id));
  endfunction

  logic same_arbiter;

  assign same_arbiter = (u_gold_arb.last_queue_r == u_gate_arb.last_queue_r) &&
                        (u_gold_arb.precede_r == u_gate_arb.precede_r) &&
                        (u_gold_arb.class_state_r == u_gate_arb.class_state_r) &&
                        (u_gold_arb.offered_r == u_gate_arb.offered_r) &&
                        (u_gold_arb.weight_r == u_gate_arb.weight_r) &&
                        (u_gold_arb.age_limit_r == u_gate_arb.age_limit_r) &&
                        (u_gold_arb.class_winner_r == u_gate_arb.class_winner_r) &&
                        (u_gold_arb.class_winner_rn_r == u_gate_arb.class_winner_rn_r) &&
                        (u_gold_arb.class_winner_idx_r == u_gate_arb.class_winner_idx_r) &&
                        (u_gold_arb.class_winner_part_r == u_gate_arb.class_winner_part_r);

  for (genvar c = 0; c < NUM_CLASS; c++) begin : g_state
    always_comb begin
      if (started_r) begin
        assert ((u_gold_arb.class_winner_r[c] & (u_gold_arb.class_winner_r[c] - 1'b1)) == '0);
        assert ((u_gold_arb.class_winner_r[c] == '0) ||
                (u_gold_arb.class_winner_r[c][u_gold_arb.class_winner_rn_r[c]] &&
                 u_gold_arb.cand[c][u_gold_arb.class_winner_rn_r[c]].valid &&
                 (u_gold_arb.cand[c][u_gold_arb.class_winner_rn_r[c]].idx == u_gold_arb.class_winner_idx_r[c]) &&
                 (u_gold_arb.cand[c][u_gold_arb.class_winner_rn_r[c]].part_id == u_gold_arb.class_winner_part_r[c])));
      end
    end

    for (genvar r = 0; r < NUM_RN; r++) begin : g_rn
      always_comb begin
        if (started_r) begin
          assert (same_offer(u_gold_arb.kept_r[c][r], u_gate_arb.kept_r[c][r]));
          assert (same_offer(u_gold_arb.patched_r[c][r], u_gate_arb.patched_r[c][r]));
          assert (g_class[c].g_rn[r].u_gold.count_r == g_class[c].g_rn[r].u_gate.count_r);
          assert (g_class[c].g_rn[r].u_gold.bypass_r == g_class[c].g_rn[r].u_gate.bypass_r);
          assert (gold_count[c][r] <= retry_count_t'(RETRY_DEPTH));
          assert (!u_gold_arb.cand[c][r].valid || (retry_count_t'(u_gold_arb.cand[c][r].idx) < gold_count[c][r]));
          for (int i = 0; i < RETRY_DEPTH; i++) begin
            assert ((retry_count_t'(i) >= gold_count[c][r]) ||
                    (g_class[c].g_rn[r].u_gold.part_r[i] == g_class[c].g_rn[r].u_gate.part_r[i]));
          end
        end
      end
    end
  end

  always_comb begin
    if (started_r) begin
      assert (same_arbiter);
    end
  end

  // Everything the ingress reads, from the first cycle after reset
  // The ingress reads the part_id of a first offer only while it is valid,
  // and a second offer only through the arbiter.
  always_comb begin
    if (started_r) begin
      assert (gold_grant == gate_grant);
      assert (gold_grant_class == gate_grant_class);
      assert (gold_grant_rn == gate_grant_rn);
      assert (gold_grant_idx == gate_grant_idx);
      assert (gold_grant_part == gate_grant_part);
      for (int c = 0; c < NUM_CLASS; c++) begin
        for (int r = 0; r < NUM_RN; r++) begin
          assert (gold_cand_idx[c][r] == gate_cand_idx[c][r]);
          assert (gold_count[c][r] == gate_count[c][r]);
          assert (gold_first[c][r].valid == gate_first[c][r].valid);
          assert (!gold_first[c][r].valid || (gold_first[c][r].part_id == gate_first[c][r].part_id));
        end
      end
    end
  end

endmodule

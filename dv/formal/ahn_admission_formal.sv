// Admission at eight IDs, driven the way the ingress and the tracker drive it
module ahn_admission_formal
  import ahn_pkg::*;
  import ahn_ingress_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic       [NUM_PART-1:0][ID_W-1:0] i_quota_min,
    input  logic       [NUM_PART-1:0][ID_W-1:0] i_quota_max,
    input  logic       [NUM_PART-1:0]           i_debt,
    input  part_mask_t                          i_waiting         [NUM_CLASS],
    input  part_mask_t                          i_offered         [NUM_CLASS],
    output part_mask_t                          o_admissible      [NUM_CLASS],
    output part_mask_t                          o_quota_ok        [NUM_CLASS],
    output part_mask_t                          o_admissible_after[NUM_CLASS],

    input  class_t                              i_head_class,
    output logic                                o_head_below_min,
    output id_t                                 o_head_id,
    input  logic                                i_lookup_load,
    input  node_t                               i_lookup_node,
    input  class_t                              i_lookup_class,
    input  part_t                               i_lookup_part,
    output logic                                o_credit_hit,
    output id_t                                 o_credit_id,
    output logic                                o_credit_below_min,
    input  logic                                i_head_alloc,
    input  logic                                i_credit_use,
    input  logic                                i_credit_release,
    input  logic                                i_grant,
    input  node_t                               i_grant_node,
    input  class_t                              i_grant_class,
    input  part_t                               i_grant_part,
    input  logic                                i_retire_valid,
    input  retire_t                             i_retire
);

  localparam int unsigned IDS = 8;

  logic started = 1'b0;
  logic [IDS-1:0] busy_r;
  part_t [IDS-1:0] part_r;

  // The head's partition and lookup class follow the key that admission
  // registers, as in the ingress, where both come from the same flit
  part_t head_part_q;
  class_t lookup_class_q;

  always_ff @(posedge i_clk) begin
    started <= 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_part_q <= '0;
      lookup_class_q <= '0;
    end else if (i_lookup_load) begin
      head_part_q <= i_lookup_part;
      lookup_class_q <= i_lookup_class;
    end
  end

  // Transactions the tracker holds, so that it retires only those
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      if (i_head_alloc) begin
        busy_r[o_head_id] <= 1'b1;
        part_r[o_head_id] <= head_part_q;
      end
      if (i_credit_use) begin
        busy_r[o_credit_id] <= 1'b1;
        part_r[o_credit_id] <= head_part_q;
      end
      if (i_retire_valid) begin
        busy_r[i_retire.id] <= 1'b0;
      end
    end
  end

  // Reset first, then the ingress rules: one head outcome a cycle, a new
  // request only where admissible, a credit spent only on a hit, and a grant
  // only where admissible once the head has taken its ID
  always_comb begin
    if (!started) begin
      assume (!i_rst_n);
    end
    assume ((32'(i_head_alloc) + 32'(i_credit_use) + 32'(i_credit_release)) <= 1);
    assume (!i_head_alloc || o_admissible[i_head_class][head_part_q]);
    assume (!(i_credit_use || i_credit_release) || o_credit_hit);
    assume (!i_credit_use || (lookup_class_q == i_head_class));
    assume (!i_grant || (i_head_alloc ? o_admissible_after[i_grant_class][i_grant_part] :
                                        o_admissible[i_grant_class][i_grant_part]));
    assume (!i_retire_valid || ((i_retire.id < id_t'(IDS)) && busy_r[i_retire.id[2:0]] &&
                                (i_retire.part_id == part_r[i_retire.id[2:0]])));
  end

  // Two partitions in use, the first and the last, with quotas up to the
  // number of IDs. The others keep zero quotas and see no traffic.
  function automatic logic used_part(input part_t part);
    used_part = (part == '0) || (part == '1);
  endfunction

  always_comb begin
    assume (used_part(i_lookup_part) && used_part(i_grant_part));
    for (int p = 0; p < NUM_PART; p++) begin
      if (used_part(part_t'(p))) begin
        assume ((i_quota_min[p] <= ID_W'(IDS)) && (i_quota_max[p] <= ID_W'(IDS)));
      end else begin
        assume ((i_quota_min[p] == '0) && (i_quota_max[p] == '0));
      end
    end
  end

  // The tracker's record agrees with the one admission checks against
  always_comb begin
    if (i_rst_n && started) begin
      assert (busy_r == u_admission.check_busy_r);
      assert (head_part_q == u_admission.lookup_part_r);
      assert (lookup_class_q == u_admission.lookup_class_r);
      for (int i = 0; i < IDS; i++) begin
        assert (!busy_r[i] || (part_r[i] == u_admission.check_charge_r[i]));
        assert (!(busy_r[i] || u_admission.check_credit_r[i]) || used_part(
            u_admission.check_charge_r[i]
        ));
      end
      for (int p = 0; p < NUM_PART; p++) begin
        assert (used_part(part_t'(p)) || (u_admission.used_r[p] == '0));
      end
    end
  end

  ahn_admission #(
      .NUM_REQ_ID(IDS)
  ) u_admission (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_quota_min       (i_quota_min),
      .i_quota_max       (i_quota_max),
      .i_debt            (i_debt),
      .i_waiting         (i_waiting),
      .i_offered         (i_offered),
      .o_admissible      (o_admissible),
      .o_quota_ok        (o_quota_ok),
      .o_admissible_after(o_admissible_after),
      .i_head_part       (head_part_q),
      .i_head_class      (i_head_class),
      .o_head_below_min  (o_head_below_min),
      .o_head_id         (o_head_id),
      .i_lookup_load     (i_lookup_load),
      .i_lookup_node     (i_lookup_node),
      .i_lookup_class    (i_lookup_class),
      .i_lookup_part     (i_lookup_part),
      .o_credit_hit      (o_credit_hit),
      .o_credit_id       (o_credit_id),
      .o_credit_below_min(o_credit_below_min),
      .i_head_alloc      (i_head_alloc),
      .i_credit_use      (i_credit_use),
      .i_credit_release  (i_credit_release),
      .i_grant           (i_grant),
      .i_grant_node      (i_grant_node),
      .i_grant_class     (i_grant_class),
      .i_grant_part      (i_grant_part),
      .i_retire_valid    (i_retire_valid),
      .i_retire          (i_retire)
  );

endmodule

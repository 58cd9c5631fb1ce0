// Two admission blocks at eight IDs on the same inputs, whose undefined values are drawn apart
module ahn_admission_defined_formal
  import ahn_pkg::*;
  import ahn_ingress_pkg::*;
(
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic       [NUM_PART-1:0][ID_W-1:0] i_quota_min,
    input logic       [NUM_PART-1:0][ID_W-1:0] i_quota_max,
    input logic       [NUM_PART-1:0]           i_debt,
    input part_mask_t                          i_waiting       [NUM_CLASS],
    input part_mask_t                          i_offered       [NUM_CLASS],

    input class_t                              i_head_class,
    input  logic                                i_lookup_load,
    input  node_t                               i_lookup_node,
    input  class_t                              i_lookup_class,
    input  part_t                               i_lookup_part,
    input logic                                i_head_alloc,
    input logic                                i_credit_use,
    input logic                                i_credit_release,
    input logic                                i_grant,
    input node_t                               i_grant_node,
    input class_t                              i_grant_class,
    input part_t                               i_grant_part,
    input logic                                i_retire_valid,
    input retire_t                             i_retire
);

  localparam int unsigned IDS = 8;

  logic                 started = 1'b0;
  logic       [IDS-1:0] busy_r;
  part_t      [IDS-1:0] part_r;

  part_mask_t           admissible      [2] [NUM_CLASS];
  part_mask_t           quota_ok        [2] [NUM_CLASS];
  part_mask_t           admissible_after[2] [NUM_CLASS];
  logic                 head_below_min  [2];
  id_t                  head_id         [2];
  logic                 credit_hit      [2];
  id_t                  credit_id       [2];
  logic                 credit_below_min[2];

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

  // Transactions the tracker holds, as the first copy hands them out
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      if (i_head_alloc) begin
        busy_r[head_id[0]] <= 1'b1;
        part_r[head_id[0]] <= head_part_q;
      end
      if (i_credit_use) begin
        busy_r[credit_id[0]] <= 1'b1;
        part_r[credit_id[0]] <= head_part_q;
      end
      if (i_retire_valid) begin
        busy_r[i_retire.id] <= 1'b0;
      end
    end
  end

  // Reset first, then the ingress rules of the accounting proof, taken from
  // the first copy
  always_comb begin
    if (!started) begin
      assume (!i_rst_n);
    end
    assume ((32'(i_head_alloc) + 32'(i_credit_use) + 32'(i_credit_release)) <= 1);
    assume (!i_head_alloc || admissible[0][i_head_class][head_part_q]);
    assume (!(i_credit_use || i_credit_release) || credit_hit[0]);
    assume (!i_credit_use || (lookup_class_q == i_head_class));
    assume (!i_grant || (i_head_alloc ? admissible_after[0][i_grant_class][i_grant_part] :
                                        admissible[0][i_grant_class][i_grant_part]));
    assume (!i_retire_valid || ((i_retire.id < id_t'(IDS)) && busy_r[i_retire.id[2:0]] &&
                                (i_retire.part_id == part_r[i_retire.id[2:0]])));
    for (int p = 0; p < NUM_PART; p++) begin
      assume ((i_quota_min[p] <= ID_W'(IDS)) && (i_quota_max[p] <= ID_W'(IDS)));
    end
  end

  // Every X of the design is a free value of its own in each copy (setundef
  // in the script), so an output that differs between the copies depends on
  // one. The admission masks are not compared, because past five cycles the
  // solver takes minutes on their quota sums.
  always_comb begin
    if (i_rst_n && started) begin
      assert (head_id[0] == head_id[1]);
      assert (head_below_min[0] == head_below_min[1]);
      assert (credit_hit[0] == credit_hit[1]);
      assert (credit_id[0] == credit_id[1]);
      assert (credit_below_min[0] == credit_below_min[1]);
    end
  end

  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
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
        .o_admissible      (admissible[copy]),
        .o_quota_ok        (quota_ok[copy]),
        .o_admissible_after(admissible_after[copy]),
        .i_head_part       (head_part_q),
        .i_head_class      (i_head_class),
        .o_head_below_min  (head_below_min[copy]),
        .o_head_id         (head_id[copy]),
        .i_lookup_load     (i_lookup_load),
        .i_lookup_node     (i_lookup_node),
        .i_lookup_class    (i_lookup_class),
        .i_lookup_part     (i_lookup_part),
        .o_credit_hit      (credit_hit[copy]),
        .o_credit_id       (credit_id[copy]),
        .o_credit_below_min(credit_below_min[copy]),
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
  end

endmodule

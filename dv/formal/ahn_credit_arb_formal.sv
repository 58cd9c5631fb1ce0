// Credit arbiter at four requesters, two partitions and two classes, started from reset
module ahn_credit_arb_formal
  import ahn_pkg::*;
  import ahn_ingress_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  retry_cand_t            i_first           [2][4],
    input  retry_cand_t            i_second          [2][4],
    input  logic        [1:0]      i_admissible      [2],
    input  logic        [1:0]      i_admissible_after[2],
    input  logic                   i_head_alloc,
    input  logic                   i_enable,
    input  logic        [1:0][3:0] i_class_weight,
    input  logic        [7:0]      i_class_age_limit,
    output logic                   o_grant_valid,
    output class_t                 o_grant_class,
    output rn_t                    o_grant_rn,
    output retry_idx_t             o_grant_idx,
    output retry_idx_t             o_cand_idx        [2][4],
    output part_t                  o_grant_part
);

  logic started = 1'b0;

  always_ff @(posedge i_clk) begin
    started <= 1'b1;
  end

  // Reset in the first cycle, and offers only of partitions that exist
  always_comb begin
    if (!started) begin
      assume (!i_rst_n);
    end
    for (int c = 0; c < 2; c++) begin
      for (int r = 0; r < 4; r++) begin
        assume (i_first[c][r].part_id < 2);
        assume (i_second[c][r].part_id < 2);
      end
    end
  end

  ahn_credit_arb #(
      .REQUESTERS(4),
      .PARTITIONS(2),
      .CLASSES   (2)
  ) u_arb (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_first           (i_first),
      .i_second          (i_second),
      .i_admissible      (i_admissible),
      .i_admissible_after(i_admissible_after),
      .i_head_alloc      (i_head_alloc),
      .i_enable          (i_enable),
      .i_class_weight    (i_class_weight),
      .i_class_age_limit (i_class_age_limit),
      .o_grant_valid     (o_grant_valid),
      .o_grant_class     (o_grant_class),
      .o_grant_rn        (o_grant_rn),
      .o_grant_idx       (o_grant_idx),
      .o_cand_idx        (o_cand_idx),
      .o_grant_part      (o_grant_part)
  );

endmodule

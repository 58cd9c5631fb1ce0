// Bandwidth regulator. Each partition has a minimum and a maximum token
// bucket, refilled every cycle by its rate up to its depth and charged one
// line per memory request. Every cycle we sort the waiting requests into five
// priority levels and register the first non-empty level as the eligible mask,
// together with the partition each request would be charged to. Only queued
// requests are sorted, from registered state, so nothing that arrives or is
// sent in a cycle reaches the levels before the next one. A request
// that requests of other partitions wait behind on its line can be sent on
// their tokens, and is then charged to the waiter whose token it used.
module ahn_bwreg
  import ahn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    /* verilator lint_off UNUSEDSIGNAL */  // only the bucket rates and depths are read here
    input cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Requests taken by the memory port
    input logic     i_push_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // the memory operation and return fields are not graded
    input mem_req_t i_push,
    /* verilator lint_on UNUSEDSIGNAL */

    // Heads that a back-invalidation slot waits on
    input logic          i_found_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // the slot number does not matter here
    input hazard_found_t i_found,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          i_retire_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // a retirement is matched by ID alone
    input retire_t       i_retire,
    /* verilator lint_on UNUSEDSIGNAL */

    // Issue decisions
    input  id_mask_t            i_pending,
    output id_mask_t            o_eligible,
    output logic [NUM_PART-1:0] o_part_token,
    output id_mask_t            o_binv_head,
    input  logic                i_issue,
    input  logic                i_issue_direct,
    input  id_mask_t            i_pick,
    output part_t               o_pick_charge_part,
    output logic                o_pick_spent,

    // Partitions waiting behind each request ID
    input logic [NUM_REQ_ID-1:0][NUM_PART-1:0] i_waiter_part,
    input logic [NUM_REQ_ID-1:0][NUM_PART-1:0] i_waiter_top,

    // Partitions in debt, which admission holds
    output logic [NUM_PART-1:0] o_debt
);

  localparam int unsigned FRAC_W = 16;
  localparam int unsigned INT_W = 10;
  localparam int unsigned BUCKET_W = INT_W + FRAC_W;
  localparam int unsigned LEVELS = 5;

  typedef logic signed [BUCKET_W-1:0] bucket_t;
  typedef logic signed [INT_W-1:0] whole_t;

  // A bucket never drops below this many lines, so the debt of a partition
  // that keeps issuing on its other bucket stays bounded.
  localparam whole_t FLOOR = -whole_t'(256);

  // Per-ID request attributes
  part_t    [NUM_ID-1:0] part_r;
  id_mask_t              top_r;
  id_mask_t              bypass_r;
  id_mask_t              binv_head_r;
  id_mask_t              push_hit;

  always_comb begin
    for (int id = 0; id < NUM_ID; id++) begin
      push_hit[id] = i_push_valid && (i_push.id == id_t'(id));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int id = 0; id < NUM_ID; id++) begin
      if (push_hit[id]) begin
        part_r[id]   <= i_push.part_id;
        top_r[id]    <= i_push.qos[QOS_W-1-:CLASS_W] == CLASS_W'(TOP_CLASS);
        bypass_r[id] <= i_push.bypass_tokens;
      end
    end
  end

  // Back-invalidation heads
  // A head found by a slot search keeps its mark until it retires, so any
  // memory request it makes meanwhile skips the token test.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      binv_head_r <= '0;
    end else begin
      for (int id = 0; id < NUM_ID; id++) begin
        if (i_retire_valid && (i_retire.id == id_t'(id))) begin
          binv_head_r[id] <= 1'b0;
        end else if (i_found_valid && i_found.hit && (i_found.id == id_t'(id))) begin
          binv_head_r[id] <= 1'b1;
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Buckets
  // ------------------------------------------------------------------

  bucket_t [NUM_PART-1:0] min_bucket_r;
  bucket_t [NUM_PART-1:0] max_bucket_r;
  logic    [NUM_PART-1:0] charge_r;
  logic    [NUM_PART-1:0] charge;
  logic    [NUM_PART-1:0] min_token;
  logic    [NUM_PART-1:0] max_token;
  logic    [NUM_PART-1:0] min_last_r;
  logic    [NUM_PART-1:0] max_last_r;
  logic                   issue_charged;

  function automatic bucket_t refill(input bucket_t level, input logic [15:0] rate,
                                     input logic [7:0] depth, input logic take);
    bucket_t sum;
    bucket_t sum_taken;
    whole_t  cap;
    logic    full;

    sum = level + bucket_t'({{INT_W{1'b0}}, rate});
    sum_taken = level + bucket_t'({{INT_W{1'b1}}, rate});
    cap = whole_t'({2'b00, depth});
    full = !sum[BUCKET_W-1] && (sum[BUCKET_W-1-:INT_W] >= cap);
    if (full) begin
      refill = {take ? cap - whole_t'(1) : cap, FRAC_W'(0)};
    end else begin
      refill = take ? sum_taken : sum;
    end
  endfunction

  // Whole tokens left after the charge that is still on its way in
  function automatic logic has_tokens(input whole_t whole, input logic charged, input whole_t count);
    has_tokens = whole >= count + whole_t'(charged);
  endfunction

  // Back-invalidation writes are charged to no partition. A request sent in
  // the cycle it arrives is sent on its own tokens and has no attributes
  // stored yet. The queue's pick is one-hot, and reading it out by OR saves
  // the ID encoder on the way to the monitor output. The scheduler makes the
  // choice between the arriving request and the pick for the monitors
  // itself, so that the late send on arrival only selects at the output.
  part_t [NUM_ID-1:0] payer;
  part_t              pick_payer;
  logic               pick_bypass;
  part_t              issue_part;
  logic               issue_bypass;

  always_comb begin
    pick_payer  = '0;
    pick_bypass = 1'b0;
    for (int id = 0; id < NUM_ID; id++) begin
      pick_payer |= {PART_W{i_pick[id]}} & payer[id];
      pick_bypass |= i_pick[id] && bypass_r[id];
    end
  end

  assign issue_part = i_issue_direct ? i_push.part_id : pick_payer;
  assign issue_bypass = i_issue_direct ? i_push.bypass_tokens : pick_bypass;
  assign issue_charged = i_issue && !issue_bypass;
  assign o_pick_charge_part = pick_payer;

  always_comb begin
    for (int p = 0; p < NUM_PART; p++) begin
      charge[p] = issue_charged && (issue_part == part_t'(p));
    end
  end

  // The charge reaches the buckets a cycle after the issue, which keeps the
  // refill adders off the pick path.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      charge_r <= '0;
      min_bucket_r <= '0;
      max_bucket_r <= '0;
    end else begin
      charge_r <= charge;
      for (int p = 0; p < NUM_PART; p++) begin
        min_bucket_r[p] <= refill(min_bucket_r[p], i_cfg.bucket_min_rate[p], i_cfg.bucket_min_depth[p],
                                  charge_r[p] && (min_bucket_r[p][BUCKET_W-1-:INT_W] != FLOOR));
        max_bucket_r[p] <= refill(max_bucket_r[p], i_cfg.bucket_max_rate[p], i_cfg.bucket_max_depth[p],
                                  charge_r[p] && (max_bucket_r[p][BUCKET_W-1-:INT_W] != FLOOR));
      end
    end
  end

  // Token flags, one copy for the sort and one for the send on arrival
  logic [NUM_PART-1:0][INT_W-1:0] min_whole;
  logic [NUM_PART-1:0][INT_W-1:0] max_whole;
  logic [NUM_PART-1:0]            arrival_min_token;
  logic [NUM_PART-1:0]            arrival_max_token;

  always_comb begin
    for (int p = 0; p < NUM_PART; p++) begin
      min_whole[p] = min_bucket_r[p][BUCKET_W-1-:INT_W];
      max_whole[p] = max_bucket_r[p][BUCKET_W-1-:INT_W];
    end
  end

  ahn_bwreg_token #(
      .WHOLE_W(INT_W)
  ) u_token (
      .i_min_whole(min_whole),
      .i_max_whole(max_whole),
      .i_charge   (charge_r),
      .o_min_token(min_token),
      .o_max_token(max_token)
  );

  ahn_bwreg_token #(
      .WHOLE_W(INT_W)
  ) u_arrival_token (
      .i_min_whole(min_whole),
      .i_max_whole(max_whole),
      .i_charge   (charge_r),
      .o_min_token(arrival_min_token),
      .o_max_token(arrival_max_token)
  );

  // Partitions down to their last whole token, for the correction below
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      min_last_r <= '0;
      max_last_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PART; p++) begin
        min_last_r[p] <= min_token[p] && !has_tokens(min_bucket_r[p][BUCKET_W-1-:INT_W], charge_r[p], 2);
        max_last_r[p] <= max_token[p] && !has_tokens(max_bucket_r[p][BUCKET_W-1-:INT_W], charge_r[p], 2);
      end
    end
  end

  // Debt
  // Every send but those of back-invalidation heads is charged to a partition
  // holding a whole token of one bucket, so only those heads take both buckets
  // below zero.
  logic [NUM_PART-1:0] debt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      debt_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PART; p++) begin
        debt_r[p] <= min_bucket_r[p][BUCKET_W-1] && max_bucket_r[p][BUCKET_W-1];
      end
    end
  end

  assign o_debt = debt_r;

  // ------------------------------------------------------------------
  // Priority levels
  // ------------------------------------------------------------------

  id_mask_t                              min_ok;
  id_mask_t                              max_ok;
  id_mask_t                              skip;
  logic     [  NUM_ID-1:0][NUM_PART-1:0] lend_min_set;
  logic     [  NUM_ID-1:0][NUM_PART-1:0] lend_max_set;
  id_mask_t                              lend_min;
  id_mask_t                              lend_max;
  id_mask_t                              lend_top_min;
  id_mask_t                              lend_top_max;
  part_t    [  NUM_ID-1:0]               lender_min;
  part_t    [  NUM_ID-1:0]               lender_max;
  id_mask_t                              own_pays;
  id_mask_t                              own_pays_r;
  logic                                  lend_max_level;
  part_t    [  NUM_ID-1:0]               lender_r;
  id_mask_t [  LEVELS-1:0]               held_level;
  id_mask_t                              eligible_nxt;
  id_mask_t                              eligible_r;
  logic     [         2:0]               level_nxt;
  logic     [         2:0]               level_r;
  logic     [NUM_PART-1:0]               spent;
  id_mask_t                              spent_id;

  function automatic part_t first_part(input logic [NUM_PART-1:0] set);
    first_part = '0;
    for (int p = NUM_PART - 1; p >= 0; p--) begin
      if (set[p]) begin
        first_part = part_t'(p);
      end
    end
  endfunction

  // Own tokens
  // A request that arrives in this cycle is not sorted yet. If it is not
  // sent at once it is pending from the next cycle, and part_r then holds
  // its partition.
  always_comb begin
    for (int id = 0; id < NUM_ID; id++) begin
      min_ok[id] = min_token[part_r[id]];
      max_ok[id] = max_token[part_r[id]];
      skip[id]   = binv_head_r[id] || bypass_r[id];
    end

    // Tokens lent by the waiters behind a request
    // A class 3 level is lent only by a partition that has both the class 3
    // waiter and the token, so the lender is the partition that pays.
    for (int id = 0; id < NUM_ID; id++) begin
      logic [NUM_PART-1:0] top_min;
      logic [NUM_PART-1:0] top_max;
      logic [NUM_PART-1:0] any_min;
      logic [NUM_PART-1:0] any_max;

      if (id < NUM_REQ_ID) begin
        top_min = i_waiter_top[id] & min_token;
        top_max = i_waiter_top[id] & max_token;
        any_min = i_waiter_part[id] & min_token;
        any_max = i_waiter_part[id] & max_token;
      end else begin
        top_min = '0;
        top_max = '0;
        any_min = '0;
        any_max = '0;
      end
      lend_top_min[id] = top_min != '0;
      lend_top_max[id] = top_max != '0;
      lend_min[id] = any_min != '0;
      lend_max[id] = any_max != '0;
      lend_min_set[id] = lend_top_min[id] ? top_min : any_min;
      lend_max_set[id] = lend_top_max[id] ? top_max : any_max;
      lender_min[id] = first_part(lend_min_set[id]);
      lender_max[id] = first_part(lend_max_set[id]);
    end

    // A request lent a level also sits in every later one, which does no
    // harm, because only the first level that is not empty counts.
    held_level[0] = i_pending & skip;
    held_level[1] = i_pending & ((min_ok & top_r) | lend_top_min);
    held_level[2] = i_pending & ((min_ok & ~top_r) | lend_min);
    held_level[3] = i_pending & ((max_ok & top_r) | lend_top_max);
    held_level[4] = i_pending & ((max_ok & ~top_r) | lend_max);
  end

  ahn_bwreg_level #(
      .LEVELS(LEVELS)
  ) u_level (
      .i_held    (held_level),
      .o_eligible(eligible_nxt),
      .o_level   (level_nxt)
  );

  // Partition charged
  // The own partition pays whenever its own tokens place the request in the
  // chosen level. When level[2] or level[4] is chosen, no waiting request has
  // a class 3 lender, so the lender sets above are the right ones there too.
  // The lender of the chosen level's bucket is registered with the flag, so
  // the pick reads the payer through a 2:1 select per ID and the registered
  // level reaches only the 16 spent flags below. A select by the level there
  // fed all 384 payer bits, which synthesis buffered as one long chain.
  assign lend_max_level = (level_nxt >= 3'd3);

  always_comb begin
    for (int id = 0; id < NUM_ID; id++) begin
      unique case (level_nxt)
        3'd1: own_pays[id] = min_ok[id] && top_r[id];
        3'd2: own_pays[id] = min_ok[id];
        3'd3: own_pays[id] = max_ok[id] && top_r[id];
        3'd4: own_pays[id] = max_ok[id];
        default: own_pays[id] = 1'b1;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eligible_r <= '0;
      level_r <= '0;
      own_pays_r <= '0;
      lender_r <= '0;
    end else begin
      eligible_r <= eligible_nxt;
      level_r <= level_nxt;
      own_pays_r <= own_pays;
      for (int id = 0; id < NUM_ID; id++) begin
        lender_r[id] <= lend_max_level ? lender_max[id] : lender_min[id];
      end
    end
  end

  always_comb begin
    for (int id = 0; id < NUM_ID; id++) begin
      payer[id] = own_pays_r[id] ? part_r[id] : lender_r[id];
    end
  end

  // The registered mask does not know of the issue in the cycle it was built.
  // A pick whose payer spent its last whole token of the mask's bucket then is
  // held back for this cycle, so no bucket is overdrawn. The test runs beside
  // the pick and is read out through it, because as a mask in front of the
  // pick each partition's flag fed all 96 IDs on the pick path.
  always_comb begin
    for (int p = 0; p < NUM_PART; p++) begin
      unique case (level_r)
        3'd1, 3'd2: spent[p] = charge_r[p] && min_last_r[p];
        3'd3, 3'd4: spent[p] = charge_r[p] && max_last_r[p];
        default: spent[p] = 1'b0;
      endcase
    end
    for (int id = 0; id < NUM_ID; id++) begin
      spent_id[id] = spent[payer[id]];
    end
  end

  assign o_eligible   = eligible_r;
  assign o_pick_spent = (i_pick & spent_id) != '0;

  // Token test of a request that arrives while nothing waits
  assign o_part_token = arrival_min_token | arrival_max_token;
  assign o_binv_head  = binv_head_r;

`ifndef SYNTHESIS
  a_token_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (arrival_min_token == min_token) && (arrival_max_token == max_token));
  a_token_test :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_part_token == (min_token | max_token));
  for (genvar p = 0; p < NUM_PART; p++) begin : g_token_checks
    a_min_token :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      min_token[p] == has_tokens(min_bucket_r[p][BUCKET_W-1-:INT_W], charge_r[p], 1));
    a_max_token :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      max_token[p] == has_tokens(max_bucket_r[p][BUCKET_W-1-:INT_W], charge_r[p], 1));
  end
  a_charge_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(charge));
  a_eligible_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (eligible_nxt & ~i_pending) == '0);
  a_eligible_has_tokens :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (eligible_nxt & ~skip & ~min_ok & ~max_ok & ~lend_min & ~lend_max) == '0);
  a_spent_not_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pick_spent |-> !i_issue || i_issue_direct);
  a_payer_has_token :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue_charged && !i_issue_direct && (level_r != 3'd0) |->
      ((level_r <= 3'd2) ? min_token[issue_part] : max_token[issue_part]));
  // Payer in its direct form, chosen in the cycle of the level. The own
  // partition is the one part_r holds in the next cycle.
  part_t [NUM_ID-1:0] own_part;
  part_t [NUM_ID-1:0] payer_nxt;

  always_comb begin
    for (int id = 0; id < NUM_ID; id++) begin
      own_part[id] = push_hit[id] ? i_push.part_id : part_r[id];
      unique case (level_nxt)
        3'd1: payer_nxt[id] = (min_ok[id] && top_r[id]) ? own_part[id] : lender_min[id];
        3'd2: payer_nxt[id] = min_ok[id] ? own_part[id] : lender_min[id];
        3'd3: payer_nxt[id] = (max_ok[id] && top_r[id]) ? own_part[id] : lender_max[id];
        3'd4: payer_nxt[id] = max_ok[id] ? own_part[id] : lender_max[id];
        default: payer_nxt[id] = own_part[id];
      endcase
    end
  end

  a_payer_rebuilt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> payer == $past(payer_nxt));
  for (genvar id = 0; id < NUM_REQ_ID; id++) begin : g_payer_checks
    // A class 3 lender is taken from the top mask alone, so it is charged
    // correctly only if the hazard CAM keeps that mask inside the part mask.
    a_waiter_top_in_part :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_waiter_top[id] & ~i_waiter_part[id]) == '0);
    a_payer_own_or_waiter :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      eligible_nxt[id] |->
        (payer_nxt[id] == own_part[id]) || i_waiter_part[id][payer_nxt[id]]);
    a_top_level_payer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      eligible_nxt[id] && ((level_nxt == 3'd1) || (level_nxt == 3'd3)) |->
        ((payer_nxt[id] == own_part[id]) && top_r[id]) || i_waiter_top[id][payer_nxt[id]]);
  end
  for (genvar p = 0; p < NUM_PART; p++) begin : g_bucket_checks
    a_min_floor :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $signed(min_bucket_r[p][BUCKET_W-1-:INT_W]) >= FLOOR);
    a_max_floor :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $signed(max_bucket_r[p][BUCKET_W-1-:INT_W]) >= FLOOR);
    a_min_depth :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      1'b1 |=> min_bucket_r[p] <= bucket_t'({2'b00, $past(i_cfg.bucket_min_depth[p]), FRAC_W'(0)}));
    a_max_depth :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      1'b1 |=> max_bucket_r[p] <= bucket_t'({2'b00, $past(i_cfg.bucket_max_depth[p]), FRAC_W'(0)}));
  end
`endif

endmodule

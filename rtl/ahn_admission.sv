// Partition admission. Every request ID is free, held by a granted credit, or
// in use, and each one not free is charged to a partition. A partition is
// admitted below its minimum, or below its maximum while the shared entries
// in use (usage above each minimum, summed) leave room, with four more for the
// top class. A partition in memory debt is admitted below its minimum only.
// We rebuild that sum every cycle from partial sums two cycles old plus the
// changes since, so a rewritten minimum pauses shared admission for two
// cycles and nothing else. A partition that reached its maximum with retries
// waiting is open to one class at a time, which moves on in turn among the
// waiting classes each time it takes an ID there. Every quota compare and the
// credit lookup of the next head are formed a cycle ahead, so the answers of
// a cycle start from registers.
module ahn_admission
  import ahn_pkg::*;
  import ahn_ingress_pkg::*;
#(
    // Fewer IDs for the proofs. The parameters keep the package names, so the
    // body reads the same at every size.
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_REQ_ID = ahn_pkg::NUM_REQ_ID,
    parameter int unsigned MIN_QUOTA_SUM_MAX = NUM_REQ_ID - TOP_CLASS_HELD
    /* verilator lint_on VARHIDDEN */
) (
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
    input  part_t                               i_head_part,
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
    /* verilator lint_off UNUSEDSIGNAL */  // the class of a retired ID plays no part in accounting
    input  retire_t                             i_retire
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned COUNT_W = ID_W;
  localparam int unsigned SUM_W = ID_W + 4;
  localparam int unsigned GROUPS = 4;
  localparam int unsigned GROUP_SIZE = NUM_PART / GROUPS;
  localparam int unsigned TURN_IDLE_CYCLES = 16;
  localparam int unsigned TURN_IDLE_W = $clog2(TURN_IDLE_CYCLES);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // Counts move by at most two either way in a cycle. Each is formed for
  // every step from its register, and the late head and grant decisions only
  // select one, so that no adder follows them.
  localparam int unsigned STEPS = 5;
  localparam int unsigned STEP_ZERO = 2;
  typedef logic [$clog2(STEPS)-1:0] step_t;

  // Lowest set bit, with a prefix OR of log depth
  function automatic logic [NUM_REQ_ID-1:0] lowest(input logic [NUM_REQ_ID-1:0] bits);
    logic [NUM_REQ_ID-1:0] below;
    below = bits << 1;
    for (int shift = 1; shift < NUM_REQ_ID; shift = shift * 2) begin
      below = below | (below << shift);
    end
    lowest = bits & ~below;
  endfunction

  function automatic id_t id_of(input logic [NUM_REQ_ID-1:0] onehot);
    id_of = '0;
    for (int i = 0; i < NUM_REQ_ID; i++) begin
      id_of = id_of | (onehot[i] ? id_t'(i) : '0);
    end
  endfunction

  // Admission state
  logic [NUM_REQ_ID-1:0] free_r;
  logic [NUM_REQ_ID-1:0] held_r;
  node_t [NUM_REQ_ID-1:0] held_node_r;
  class_t [NUM_REQ_ID-1:0] held_class_r;
  part_t [NUM_REQ_ID-1:0] held_part_r;
  logic [NUM_REQ_ID-1:0] held_below_min_r;
  logic [NUM_REQ_ID-1:0] first_r;
  logic late_grant_r;
  logic [NUM_REQ_ID-1:0] late_grant_id_r;
  logic [NUM_REQ_ID-1:0] late_below_r;
  logic late_key_match_r;
  node_t late_node_r;
  class_t late_class_r;
  part_t late_part_r;
  count_t free_count_r;
  count_t [NUM_PART-1:0] used_r;

  // Quota compares a cycle ahead: usage less minimum and less maximum, and
  // the shared pool less the shared entries in use
  sum_t [NUM_PART-1:0] min_gap_r;
  sum_t [NUM_PART-1:0] max_gap_r;
  sum_t pool_gap_r;

  // Credit lookup a cycle ahead
  node_t lookup_node_r;
  class_t lookup_class_r;
  part_t lookup_part_r;
  logic [NUM_REQ_ID-1:0] match_r;

  // Turns of capped partitions
  logic [NUM_PART-1:0] capped_r;
  class_t [NUM_PART-1:0] turn_r;
  logic [NUM_PART-1:0][TURN_IDLE_W-1:0] turn_idle_r;

  // Quota bookkeeping
  count_t [NUM_PART-1:0] min_r;
  sum_t [GROUPS-1:0] excess_part_r;
  sum_t delta_r;
  sum_t [1:0] min_sum_part_r;
  count_t pool_r;
  logic [1:0] freeze_r;

  logic retire;
  logic [NUM_PART-1:0] below_min;
  logic [NUM_PART-1:0] below_min_next;
  logic [NUM_PART-1:0] below_max;
  logic [NUM_PART-1:0] below_max_next;
  logic [NUM_PART-1:0] reach_minus2;
  logic [NUM_PART-1:0] reach_minus1;
  logic [NUM_PART-1:0] reach_zero;
  logic [NUM_PART-1:0] reach_plus1;
  logic [NUM_PART-1:0] any_waiting;
  logic [NUM_PART-1:0] capped;
  part_mask_t class_open[NUM_CLASS];
  part_mask_t quota_rules[NUM_CLASS];
  logic [NUM_PART-1:0] turn_idle;
  logic any_free;
  logic two_free;
  logic room_low;
  logic room_top;
  logic room_low_next;
  logic room_top_next;
  logic head_shared;
  node_t lookup_node;
  class_t lookup_class;
  part_t lookup_part;
  logic [NUM_REQ_ID-1:0] match_nxt;
  logic late_key_hit;
  logic [NUM_REQ_ID-1:0] match_first;
  logic late_below_first;
  logic [NUM_REQ_ID-1:0] credit_match;
  logic [NUM_REQ_ID-1:0] credit_first;
  logic [NUM_REQ_ID-1:0] credit_next;
  logic [NUM_REQ_ID-1:0] late_match;
  logic late_first;
  logic [NUM_REQ_ID-1:0] first_now;
  logic [NUM_REQ_ID-1:0] first_nxt;
  logic [NUM_REQ_ID-1:0] head_first;
  logic [NUM_REQ_ID-1:0] free_reversed;
  logic [NUM_REQ_ID-1:0] grant_last_reversed;
  logic [NUM_REQ_ID-1:0] grant_last;
  id_t grant_id;
  logic grant_below_min;
  logic [NUM_PART-1:0] head_hit;
  logic [NUM_PART-1:0] grant_hit;
  logic [NUM_PART-1:0] release_hit;
  logic [NUM_PART-1:0] retire_hit;
  logic head_charge;
  logic head_charge_granted;
  logic grant_charge;
  sum_t delta_settled;
  sum_t delta_alone;
  sum_t delta_granted;
  sum_t delta;
  logic [NUM_REQ_ID-1:0] free_nxt;
  logic [NUM_REQ_ID-1:0] held_nxt;
  count_t [NUM_PART-1:0][STEPS-1:0] used_step;
  count_t [NUM_PART-1:0] used_nxt;
  sum_t [NUM_PART-1:0] min_gap_base;
  sum_t [NUM_PART-1:0] max_gap_base;
  sum_t [NUM_PART-1:0][STEPS-1:0] min_gap_step;
  sum_t [NUM_PART-1:0][STEPS-1:0] max_gap_step;
  sum_t [NUM_PART-1:0] min_gap_nxt;
  sum_t [NUM_PART-1:0] max_gap_nxt;
  count_t [STEPS-1:0] free_count_step;
  step_t free_count_settled;
  count_t free_count_nxt;
  sum_t excess_sum;
  sum_t excess_base;
  sum_t [STEPS-1:0] pool_gap_step;
  sum_t pool_gap_nxt;
  sum_t min_sum;
  count_t pool_nxt;

  assign retire = i_retire_valid && (i_retire.id < id_t'(NUM_REQ_ID));

  // Per-partition tests of the gaps
  always_comb begin
    for (int p = 0; p < NUM_PART; p++) begin
      below_min[p] = min_gap_r[p] < 0;
      below_min_next[p] = min_gap_r[p] < -1;
      below_max[p] = max_gap_r[p] < 0;
      below_max_next[p] = max_gap_r[p] < -1;
      reach_minus2[p] = min_gap_r[p] >= 2;
      reach_minus1[p] = min_gap_r[p] >= 1;
      reach_zero[p] = min_gap_r[p] >= 0;
      reach_plus1[p] = min_gap_r[p] >= -1;
    end
  end

  assign any_free = free_count_r != '0;
  assign two_free = free_count_r > count_t'(1);
  assign room_low = (freeze_r == '0) && (pool_gap_r > 0);
  assign room_top = (freeze_r == '0) && (pool_gap_r > -sum_t'(TOP_CLASS_HELD));
  assign room_low_next = (freeze_r == '0) && (pool_gap_r > 1);
  assign room_top_next = (freeze_r == '0) && (pool_gap_r > 1 - sum_t'(TOP_CLASS_HELD));
  assign head_shared = !below_min[i_head_part];

  // Capped partitions and the class each one is open to
  always_comb begin
    for (int p = 0; p < NUM_PART; p++) begin
      any_waiting[p] = 1'b0;
      for (int c = 0; c < NUM_CLASS; c++) begin
        any_waiting[p] = any_waiting[p] || i_waiting[c][p];
      end
      capped[p] = any_waiting[p] && (capped_r[p] || !below_max[p]);
    end
    for (int c = 0; c < NUM_CLASS; c++) begin
      for (int p = 0; p < NUM_PART; p++) begin
        class_open[c][p] = !capped[p] || below_min[p] || (turn_r[p] == class_t'(c));
      end
    end
  end

  // The turn moves on when its class takes an ID of the partition or does
  // not wait in it, to the next class that waits there. It also moves on
  // after TURN_IDLE_CYCLES in which the partition had room for the class but
  // no requester of the class offered it, which happens when they all offer
  // only older retries held in another capped partition. Without that, two
  // capped partitions could wait on each other's turns for good.
  always_comb begin
    for (int p = 0; p < NUM_PART; p++) begin
      turn_idle[p] = capped[p] && quota_rules[turn_r[p]][p] && !i_offered[turn_r[p]][p];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capped_r <= '0;
      turn_r <= '0;
      turn_idle_r <= '0;
    end else begin
      capped_r <= capped;
      for (int p = 0; p < NUM_PART; p++) begin
        if (capped[p] && (
            (i_grant && (i_grant_part == part_t'(p)) && (i_grant_class == turn_r[p])) ||
            (i_head_alloc && (i_head_part == part_t'(p)) && (i_head_class == turn_r[p])) ||
            !i_waiting[turn_r[p]][p] || (turn_idle[p] && (turn_idle_r[p] == '1)))) begin
          turn_idle_r[p] <= '0;
          for (int k = NUM_CLASS; k >= 1; k--) begin
            class_t next;
            next = turn_r[p] + class_t'(k);
            if (i_waiting[next][p]) begin
              turn_r[p] <= next;
            end
          end
        end else if (turn_idle[p]) begin
          turn_idle_r[p] <= turn_idle_r[p] + 1'b1;
        end else begin
          turn_idle_r[p] <= '0;
        end
      end
    end
  end

  // Admissible partitions per class, now and after a head allocation. The
  // quota part alone, without the free-ID check, is what the retry queues
  // offer by. Debt closes the shared pool and the maximum to its partition,
  // so the queues stop offering a debtor's retries and the arbiter's winner
  // check agrees with the head decision.
  always_comb begin
    for (int c = 0; c < NUM_CLASS; c++) begin
      for (int p = 0; p < NUM_PART; p++) begin
        logic room;
        logic room_after;
        logic same;
        room = !i_debt[p] && ((c == TOP_CLASS) ? room_top : room_low);
        room_after = !i_debt[p] && ((c == TOP_CLASS) ? (head_shared ? room_top_next : room_top) :
                                                       (head_shared ? room_low_next : room_low));
        same = part_t'(p) == i_head_part;
        quota_rules[c][p] = below_max[p] && (below_min[p] || room);
        o_quota_ok[c][p] = class_open[c][p] && quota_rules[c][p];
        o_admissible[c][p] = o_quota_ok[c][p] && any_free;
        o_admissible_after[c][p] = class_open[c][p] &&
                                   (same ? below_max_next[p] : below_max[p]) && two_free &&
                                   ((same ? below_min_next[p] : below_min[p]) || room_after);
      end
    end
  end

  assign o_head_below_min = below_min[i_head_part];

  // Lowest free ID for the head, highest for a grant
  // IDs are read out of one-hot vectors by OR, so that no 88-step priority
  // chain sits on the path.
  always_comb begin
    head_first = lowest(free_r);
    free_reversed = {<<{free_r}};
    grant_last_reversed = lowest(free_reversed);
    grant_last = {<<{grant_last_reversed}};
  end

  assign o_head_id = id_of(head_first);
  assign grant_id  = id_of(grant_last);

  // Lowest credit of each key
  // A grant joins the flags one cycle late, because the grant is decided late
  // in the cycle and the flag update needs a compare against every credit.
  // Nothing can spend the new credit in that cycle, but a credit of the same
  // key can, so first_now folds the late grant in before the flags move on.
  always_comb begin
    for (int i = 0; i < NUM_REQ_ID; i++) begin
      late_match[i] = held_r[i] && (held_node_r[i] == late_node_r) &&
                      (held_class_r[i] == late_class_r) && (held_part_r[i] == late_part_r);
    end
    late_first = late_grant_r && ((late_match & late_below_r) == '0);
    first_now  = late_first ? ((first_r & ~late_match) | late_grant_id_r) : first_r;
  end

  // Credit lookup of the next head
  // The 88 compares end in match_r. In the next cycle the matches lack only
  // the grant of this cycle, whose ID was free here, and credits spent here
  // drop out with held_r.
  always_comb begin
    lookup_node  = i_lookup_load ? i_lookup_node : lookup_node_r;
    lookup_class = i_lookup_load ? i_lookup_class : lookup_class_r;
    lookup_part  = i_lookup_load ? i_lookup_part : lookup_part_r;
    for (int i = 0; i < NUM_REQ_ID; i++) begin
      match_nxt[i] = held_r[i] && (held_node_r[i] == lookup_node) &&
                     (held_class_r[i] == lookup_class) && (held_part_r[i] == lookup_part);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_node_r <= '0;
      lookup_class_r <= '0;
      lookup_part_r <= '0;
      match_r <= '0;
    end else begin
      lookup_node_r <= lookup_node;
      lookup_class_r <= lookup_class;
      lookup_part_r <= lookup_part;
      match_r <= match_nxt;
    end
  end

  // Credit lookup
  // The lowest matching credit is the flagged one, unless the late grant has
  // the key and no flagged credit of the key lies below it. Whether the late
  // grant has the key, and which IDs lie below it, are registered with it.
  always_comb begin
    late_key_hit = late_grant_r && late_key_match_r;
    credit_match = (match_r & held_r) | (late_key_hit ? late_grant_id_r : '0);
    match_first = match_r & held_r & first_r;
    late_below_first = (match_first & late_below_r) != '0;
    credit_first = (late_key_hit && !late_below_first) ? late_grant_id_r : match_first;
    credit_next = lowest(credit_match & ~first_now);
  end

  assign o_credit_hit = late_key_hit || (match_first != '0);
  assign o_credit_id = id_of(credit_first);
  assign o_credit_below_min = |(credit_first & held_below_min_r);

  always_comb begin
    first_nxt = first_now;
    if (i_credit_use || i_credit_release) begin
      first_nxt = (first_nxt & ~credit_first) | credit_next;
    end
  end

  // The head goes first within a cycle, so a grant to its partition sees its ID
  assign grant_below_min = (i_head_alloc && (i_grant_part == i_head_part)) ?
                           !reach_plus1[i_grant_part] : !reach_zero[i_grant_part];

  // Charges to the shared count. The events are taken retire, release, grant,
  // head, which keeps the late head decision last; the sum does not depend on
  // the order. Each charge is formed with and without a grant, and the grant
  // selects.
  always_comb begin
    int offset;
    delta_settled = '0;

    if (retire && reach_minus1[i_retire.part_id]) begin
      delta_settled = delta_settled - 1;
    end

    offset = (retire && (i_retire.part_id == lookup_part_r)) ? -1 : 0;
    if (i_credit_release) begin
      if ((offset == 0) ? reach_minus1[lookup_part_r] : reach_minus2[lookup_part_r]) begin
        delta_settled = delta_settled - 1;
      end
    end

    offset = 0;
    if (retire && (i_retire.part_id == i_grant_part)) offset--;
    if (i_credit_release && (lookup_part_r == i_grant_part)) offset--;
    grant_charge = (offset == 0) ? reach_zero[i_grant_part] :
                   (offset == -1) ? reach_minus1[i_grant_part] : reach_minus2[i_grant_part];

    offset = 0;
    if (retire && (i_retire.part_id == i_head_part)) offset--;
    if (i_credit_release && (lookup_part_r == i_head_part)) offset--;
    head_charge = i_head_alloc && ((offset == 0) ? reach_zero[i_head_part] :
                                   (offset == -1) ? reach_minus1[i_head_part] :
                                   reach_minus2[i_head_part]);
    if (i_grant_part == i_head_part) offset++;
    head_charge_granted = i_head_alloc && ((offset == 1) ? reach_plus1[i_head_part] :
                                           (offset == 0) ? reach_zero[i_head_part] :
                                           (offset == -1) ? reach_minus1[i_head_part] :
                                           reach_minus2[i_head_part]);

    delta_alone = delta_settled + SUM_W'(head_charge);
    delta_granted = delta_settled + SUM_W'(grant_charge) + SUM_W'(head_charge_granted);
    delta = i_grant ? delta_granted : delta_alone;
  end

  // Partition of each event
  always_comb begin
    for (int p = 0; p < NUM_PART; p++) begin
      head_hit[p] = i_head_alloc && (i_head_part == part_t'(p));
      grant_hit[p] = i_grant && (i_grant_part == part_t'(p));
      release_hit[p] = i_credit_release && (lookup_part_r == part_t'(p));
      retire_hit[p] = retire && (i_retire.part_id == part_t'(p));
    end
  end

  // Next IDs and usage
  always_comb begin
    free_nxt = free_r;
    held_nxt = held_r;
    if (i_head_alloc) begin
      free_nxt = free_nxt & ~head_first;
    end
    if (i_grant) begin
      free_nxt = free_nxt & ~grant_last;
      held_nxt = held_nxt | grant_last;
    end
    if (i_credit_use || i_credit_release) begin
      held_nxt = held_nxt & ~credit_first;
    end
    if (i_credit_release) begin
      free_nxt = free_nxt | credit_first;
    end
    if (retire) begin
      free_nxt[i_retire.id] = 1'b1;
    end

    // The gaps take the quotas of this cycle, which min_r holds in the next
    // one. The maximum is read one cycle late in the same way.
    for (int p = 0; p < NUM_PART; p++) begin
      step_t settled;
      min_gap_base[p] = sum_t'(used_r[p]) - sum_t'(i_quota_min[p]);
      max_gap_base[p] = sum_t'(used_r[p]) - sum_t'(i_quota_max[p]);
      for (int k = 0; k < STEPS; k++) begin
        used_step[p][k] = used_r[p] + count_t'(k) - count_t'(STEP_ZERO);
        min_gap_step[p][k] = min_gap_base[p] + sum_t'(k) - sum_t'(STEP_ZERO);
        max_gap_step[p][k] = max_gap_base[p] + sum_t'(k) - sum_t'(STEP_ZERO);
      end
      settled = step_t'(STEP_ZERO) + step_t'(head_hit[p]) - step_t'(release_hit[p]) -
                step_t'(retire_hit[p]);
      used_nxt[p] = grant_hit[p] ? used_step[p][settled+1'b1] : used_step[p][settled];
      min_gap_nxt[p] = grant_hit[p] ? min_gap_step[p][settled+1'b1] : min_gap_step[p][settled];
      max_gap_nxt[p] = grant_hit[p] ? max_gap_step[p][settled+1'b1] : max_gap_step[p][settled];
    end

    for (int k = 0; k < STEPS; k++) begin
      free_count_step[k] = free_count_r + count_t'(k) - count_t'(STEP_ZERO);
    end
    free_count_settled = step_t'(STEP_ZERO) + step_t'(retire) + step_t'(i_credit_release) -
                         step_t'(i_head_alloc);
    free_count_nxt = i_grant ? free_count_step[free_count_settled-1'b1] :
                               free_count_step[free_count_settled];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r <= '1;
      held_r <= '0;
      first_r <= '0;
      late_grant_r <= 1'b0;
      free_count_r <= count_t'(NUM_REQ_ID);
      used_r <= '0;
      min_gap_r <= '0;
    end else begin
      free_r <= free_nxt;
      held_r <= held_nxt;
      first_r <= first_nxt;
      late_grant_r <= i_grant;
      free_count_r <= free_count_nxt;
      used_r <= used_nxt;
      min_gap_r <= min_gap_nxt;
    end
  end

  // Reset takes the gap to the maximum of the same cycle, as an idle cycle would
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PART; p++) begin
      if (!i_rst_n) begin
        max_gap_r[p] <= -sum_t'(i_quota_max[p]);
      end else begin
        max_gap_r[p] <= max_gap_nxt[p];
      end
    end
  end

  // Credit records
  always_ff @(posedge i_clk) begin
    late_grant_id_r <= grant_last;
    for (int i = 0; i < NUM_REQ_ID; i++) begin
      late_below_r[i] <= |(grant_last >> (i + 1));
    end
    late_key_match_r <= (i_grant_node == lookup_node) && (i_grant_class == lookup_class) &&
                        (i_grant_part == lookup_part);
    late_node_r <= i_grant_node;
    late_class_r <= i_grant_class;
    late_part_r <= i_grant_part;
    for (int i = 0; i < NUM_REQ_ID; i++) begin
      if (i_grant && grant_last[i]) begin
        held_node_r[i] <= i_grant_node;
        held_class_r[i] <= i_grant_class;
        held_part_r[i] <= i_grant_part;
        held_below_min_r[i] <= grant_below_min;
      end
    end
  end

  // Recount of the shared entries and the pool
  always_comb begin
    excess_sum = '0;
    for (int g = 0; g < GROUPS; g++) begin
      excess_sum = excess_sum + excess_part_r[g];
    end
    excess_base = excess_sum + delta_r;
    min_sum = min_sum_part_r[0] + min_sum_part_r[1];
    pool_nxt = (min_sum >= SUM_W'(MIN_QUOTA_SUM_MAX)) ? '0 :
               count_t'(SUM_W'(MIN_QUOTA_SUM_MAX) - min_sum);
    for (int k = 0; k < STEPS; k++) begin
      pool_gap_step[k] = sum_t'(pool_nxt) - excess_base - SUM_W'(k) + SUM_W'(STEP_ZERO);
    end
    pool_gap_nxt = i_grant ? pool_gap_step[step_t'(delta_granted+SUM_W'(STEP_ZERO))] :
                             pool_gap_step[step_t'(delta_alone+SUM_W'(STEP_ZERO))];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      min_r <= '0;
      excess_part_r <= '0;
      delta_r <= '0;
      pool_gap_r <= '0;
      min_sum_part_r <= '0;
      pool_r <= '0;
      freeze_r <= 2'd2;
    end else begin
      min_r <= i_quota_min;
      if (i_quota_min != min_r) begin
        freeze_r <= 2'd2;
      end else if (freeze_r != '0) begin
        freeze_r <= freeze_r - 1'b1;
      end

      for (int g = 0; g < GROUPS; g++) begin
        sum_t part_sum;
        part_sum = '0;
        for (int k = 0; k < GROUP_SIZE; k++) begin
          int p;
          p = g * GROUP_SIZE + k;
          if (min_gap_r[p] > 0) begin
            part_sum = part_sum + min_gap_r[p];
          end
        end
        excess_part_r[g] <= part_sum;
      end
      delta_r <= delta;
      pool_gap_r <= pool_gap_nxt;

      for (int h = 0; h < 2; h++) begin
        sum_t part_sum;
        part_sum = '0;
        for (int k = 0; k < NUM_PART / 2; k++) begin
          part_sum = part_sum + SUM_W'(min_r[h*NUM_PART/2+k]);
        end
        min_sum_part_r[h] <= part_sum;
      end
      pool_r <= pool_nxt;
    end
  end

`ifndef SYNTHESIS
  function automatic int used_total();
    used_total = 0;
    for (int p = 0; p < NUM_PART; p++) begin
      used_total += int'(used_r[p]);
    end
  endfunction

  a_free_held_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (free_r & held_r) == '0);
  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      free_r
  ) == int'(free_count_r));
  a_usage_balance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    used_total() + int'(free_count_r) == NUM_REQ_ID);
  a_head_id_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_head_alloc |-> free_r[o_head_id]);
  a_grant_id_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> free_r[grant_id]);
  a_two_allocations_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_head_alloc && i_grant |-> o_head_id != grant_id);
  a_credit_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_credit_use || i_credit_release |-> o_credit_hit);
  a_credit_lowest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_first == lowest(credit_match));
  a_credit_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_credit_hit == (credit_match != '0) && (!o_credit_hit || credit_first[o_credit_id]));
  a_first_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) first_now == first_of_keys());
  a_credit_single_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_credit_use && i_credit_release));
  a_retire_in_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    retire |-> !free_r[i_retire.id] && !held_r[i_retire.id] && used_r[i_retire.part_id] != '0);
  a_retire_request_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_retire_valid |-> i_retire.id < id_t'(NUM_REQ_ID));
  for (genvar c = 0; c < NUM_CLASS; c++) begin : g_debt_checks
    a_debt_refused :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_quota_ok[c] & i_debt & ~below_min) == '0);
    a_debt_refused_after :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_admissible_after[c] & i_debt & ~below_min) == '0);
    a_below_min_admitted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (below_min & below_max & ~o_quota_ok[c]) == '0);
  end

  a_excess_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    freeze_r == '0 |-> int'(pool_gap_r) == int'(pool_r) - excess_now());

  function automatic logic [NUM_REQ_ID-1:0] first_of_keys();
    first_of_keys = held_r;
    for (int i = 0; i < NUM_REQ_ID; i++) begin
      for (int j = 0; j < i; j++) begin
        if (held_r[j] && held_node_r[j] == held_node_r[i] && held_class_r[j] == held_class_r[i] &&
            held_part_r[j] == held_part_r[i]) begin
          first_of_keys[i] = 1'b0;
        end
      end
    end
  endfunction

  function automatic int excess_now();
    excess_now = 0;
    for (int p = 0; p < NUM_PART; p++) begin
      if (used_r[p] > min_r[p]) excess_now += int'(used_r[p]) - int'(min_r[p]);
    end
  endfunction
`endif

  // ID accounting, in simulation and in the proof
  // We follow every ID through its events with a record of our own, so an
  // ID that is lost, doubled or charged twice shows up against free_r,
  // held_r and used_r. The shared count is then taken from used_r and the
  // rules, not from the pipelined sum.
`ifndef SYNTHESIS
  `define AHN_ADMISSION_ACCOUNTING
`elsif FORMAL
  `define AHN_ADMISSION_ACCOUNTING
`endif

`ifdef AHN_ADMISSION_ACCOUNTING
  localparam int unsigned CHECK_SUM_W = ID_W + PART_W + 2;

  typedef logic [CHECK_SUM_W-1:0] check_sum_t;

  logic [NUM_REQ_ID-1:0] check_credit_r;
  logic [NUM_REQ_ID-1:0] check_busy_r;
  part_t [NUM_REQ_ID-1:0] check_charge_r;
  count_t [NUM_PART-1:0] check_min_r;
  count_t [NUM_PART-1:0] check_max_r;
  logic [NUM_REQ_ID-1:0] check_match;
  check_sum_t [NUM_PART-1:0] check_usage;
  check_sum_t check_shared;
  check_sum_t check_pool;
  check_sum_t check_min_sum;
  logic check_head_shared;
  logic check_grant_shared;
  logic check_low_head;
  logic check_low_grant;

  // Credits and transactions by ID
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_credit_r <= '0;
      check_busy_r   <= '0;
    end else begin
      if (i_head_alloc) begin
        check_busy_r[o_head_id]   <= 1'b1;
        check_charge_r[o_head_id] <= i_head_part;
      end
      if (i_grant) begin
        check_credit_r[grant_id] <= 1'b1;
        check_charge_r[grant_id] <= i_grant_part;
      end
      if (i_credit_use || i_credit_release) begin
        check_credit_r[o_credit_id] <= 1'b0;
      end
      if (i_credit_use) begin
        check_busy_r[o_credit_id] <= 1'b1;
      end
      if (retire) begin
        check_busy_r[i_retire.id] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_min_r <= '0;
    end else begin
      check_min_r <= i_quota_min;
    end
    check_max_r <= i_quota_max;
  end

  // Credits of the head's key, compared directly
  always_comb begin
    for (int i = 0; i < NUM_REQ_ID; i++) begin
      check_match[i] = held_r[i] && (held_node_r[i] == lookup_node_r) &&
                       (held_class_r[i] == lookup_class_r) && (held_part_r[i] == lookup_part_r);
    end
  end

  // Usage, shared entries and pool as the rules define them
  always_comb begin
    check_min_sum = '0;
    for (int p = 0; p < NUM_PART; p++) begin
      check_usage[p] = '0;
      for (int i = 0; i < NUM_REQ_ID; i++) begin
        if ((check_credit_r[i] || check_busy_r[i]) && (check_charge_r[i] == part_t'(p))) begin
          check_usage[p] = check_usage[p] + 1'b1;
        end
      end
      check_min_sum = check_min_sum + CHECK_SUM_W'(check_min_r[p]);
    end

    check_shared = '0;
    for (int p = 0; p < NUM_PART; p++) begin
      if (used_r[p] > check_min_r[p]) begin
        check_shared = check_shared + CHECK_SUM_W'(used_r[p]) - CHECK_SUM_W'(check_min_r[p]);
      end
    end
    check_pool = (check_min_sum >= CHECK_SUM_W'(MIN_QUOTA_SUM_MAX)) ? '0 :
                 CHECK_SUM_W'(MIN_QUOTA_SUM_MAX) - check_min_sum;

    check_head_shared = i_head_alloc && (used_r[i_head_part] >= check_min_r[i_head_part]);
    check_grant_shared = i_grant && ((CHECK_SUM_W'(used_r[i_grant_part]) +
        CHECK_SUM_W'(i_head_alloc && (i_head_part == i_grant_part))) >=
        CHECK_SUM_W'(check_min_r[i_grant_part]));
    check_low_head = check_head_shared && (i_head_class != class_t'(TOP_CLASS));
    check_low_grant = check_grant_shared && (i_grant_class != class_t'(TOP_CLASS));
  end

  // Every ID free, held by a credit or busy, never two of them
  f_credits_held :
  assert property (@(posedge i_clk) !i_rst_n || (held_r == check_credit_r));
  f_free_rest :
  assert property (@(posedge i_clk) !i_rst_n || (free_r == ~(check_credit_r | check_busy_r)));
  f_credit_not_busy :
  assert property (@(posedge i_clk) !i_rst_n || ((check_credit_r & check_busy_r) == '0));
  f_spent_credit_held :
  assert property (@(posedge i_clk) !i_rst_n ||
    !(i_credit_use || i_credit_release) || check_credit_r[o_credit_id]);
  f_retired_busy :
  assert property (@(posedge i_clk) !i_rst_n || !retire ||
    (check_busy_r[i_retire.id] && (check_charge_r[i_retire.id] == i_retire.part_id)));
  for (genvar p = 0; p < NUM_PART; p++) begin : g_check_usage
    f_usage :
    assert property (@(posedge i_clk) !i_rst_n || (CHECK_SUM_W'(used_r[p]) == check_usage[p]));
    f_min_gap :
    assert property (@(posedge i_clk) !i_rst_n ||
      (min_gap_r[p] == sum_t'(used_r[p]) - sum_t'(check_min_r[p])));
    f_max_gap :
    assert property (@(posedge i_clk) !i_rst_n ||
      (max_gap_r[p] == sum_t'(used_r[p]) - sum_t'(check_max_r[p])));
  end

  // The lookup made a cycle ahead finds exactly the credits of the key
  f_credit_match :
  assert property (@(posedge i_clk) !i_rst_n || (credit_match == check_match));

  // The four entries above the pool go to the top class alone
  f_top_entries_head :
  assert property (@(posedge i_clk) !i_rst_n || !check_low_head || (check_shared < check_pool));
  f_top_entries_grant :
  assert property (@(posedge i_clk) !i_rst_n || !check_low_grant ||
    ((check_shared + CHECK_SUM_W'(check_head_shared)) < check_pool));

`ifdef FORMAL
  // Helper invariants for the induction
  logic [NUM_REQ_ID-1:0] check_first;
  logic [NUM_REQ_ID-1:0] check_first_before;
  logic [NUM_REQ_ID-1:0] check_old;
  logic [NUM_REQ_ID-1:0] check_late_below;
  count_t check_free_count;

  // Flags over every held credit, and over those held before the late grant
  always_comb begin
    check_free_count = '0;
    check_old = held_r & ~(late_grant_r ? late_grant_id_r : '0);
    for (int i = 0; i < NUM_REQ_ID; i++) begin
      check_late_below[i] = |(late_grant_id_r >> (i + 1));
    end
    for (int i = 0; i < NUM_REQ_ID; i++) begin
      check_free_count = check_free_count + count_t'(free_r[i]);
      check_first[i] = held_r[i];
      check_first_before[i] = check_old[i];
      for (int j = 0; j < i; j++) begin
        if ((held_node_r[j] == held_node_r[i]) && (held_class_r[j] == held_class_r[i]) &&
            (held_part_r[j] == held_part_r[i])) begin
          if (held_r[j]) check_first[i] = 1'b0;
          if (check_old[j]) check_first_before[i] = 1'b0;
        end
      end
    end
  end

  sum_t check_part_sum;
  sum_t check_min_part_sum;

  always_comb begin
    check_part_sum = '0;
    for (int g = 0; g < GROUPS; g++) begin
      check_part_sum = check_part_sum + excess_part_r[g];
    end
    check_min_part_sum = min_sum_part_r[0] + min_sum_part_r[1];
  end

  f_free_count :
  assert property (@(posedge i_clk) !i_rst_n || (free_count_r == check_free_count));
  f_min_stable :
  assert property (@(posedge i_clk) !i_rst_n || (freeze_r <= 2'd2));
  f_min_copy :
  assert property (@(posedge i_clk) !i_rst_n || (check_min_r == min_r));
  f_excess_partial :
  assert property (@(posedge i_clk) !i_rst_n || (freeze_r > 2'd1) ||
    ((CHECK_SUM_W'(check_part_sum) + CHECK_SUM_W'(delta_r)) == check_shared));
  f_excess :
  assert property (@(posedge i_clk) !i_rst_n || (freeze_r != '0) ||
    ((CHECK_SUM_W'(pool_r) - CHECK_SUM_W'(pool_gap_r)) == check_shared));
  f_min_partial :
  assert property (@(posedge i_clk) !i_rst_n || (freeze_r > 2'd1) || (CHECK_SUM_W'($unsigned(
      check_min_part_sum
  )) == check_min_sum));
  f_pool :
  assert property (@(posedge i_clk) !i_rst_n || (freeze_r != '0) ||
    (CHECK_SUM_W'(pool_r) == check_pool));
  f_first_flags :
  assert property (@(posedge i_clk) !i_rst_n || (first_now == check_first));
  f_first_before_grant :
  assert property (@(posedge i_clk) !i_rst_n || (first_r == check_first_before));
  f_late_key :
  assert property (@(posedge i_clk) !i_rst_n || !late_grant_r ||
    (late_key_match_r == ((late_node_r == lookup_node_r) && (late_class_r == lookup_class_r) &&
                          (late_part_r == lookup_part_r))));
  f_late_below :
  assert property (@(posedge i_clk) !i_rst_n || (late_below_r == check_late_below));
  f_late_grant :
  assert property (@(posedge i_clk) !i_rst_n || !late_grant_r || (((late_grant_id_r & (late_grant_id_r - 1'b1)) == '0) &&
    ((late_grant_id_r & held_r) != '0) && (held_node_r[id_of(
      late_grant_id_r
  )] == late_node_r) && (held_class_r[id_of(
      late_grant_id_r
  )] == late_class_r) && (held_part_r[id_of(
      late_grant_id_r
  )] == late_part_r)));
  for (genvar i = 0; i < NUM_REQ_ID; i++) begin : g_check_credit
    f_credit_part :
    assert property (@(posedge i_clk) !i_rst_n || !held_r[i] || (held_part_r[i] == check_charge_r[i]));
  end
`endif
  `undef AHN_ADMISSION_ACCOUNTING
`endif

endmodule

// Credit arbiter. The retry queues offer, per requester and class, the retry
// to grant next and the one to grant after it. Each class serves its
// requesters least recently granted first, by a precedence matrix that a
// grant rewrites so that the winner goes behind every other requester. We
// search every class in the cycle the offers are made and register its
// winner, and the next cycle picks a class by weighted round robin with aging
// and checks that winner's partition.
module ahn_credit_arb
  import ahn_pkg::*;
  import ahn_ingress_pkg::*;
#(
    parameter int unsigned REQUESTERS = NUM_RN,
    parameter int unsigned PARTITIONS = NUM_PART,
    parameter int unsigned CLASSES    = NUM_CLASS
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  retry_cand_t                       i_first           [CLASSES][REQUESTERS],
    input  retry_cand_t                       i_second          [CLASSES][REQUESTERS],
    input  logic        [PARTITIONS-1:0]      i_admissible      [CLASSES],
    input  logic        [PARTITIONS-1:0]      i_admissible_after[CLASSES],
    input  logic                              i_head_alloc,
    input  logic                              i_enable,
    input  logic        [   CLASSES-1:0][3:0] i_class_weight,
    input  logic        [           7:0]      i_class_age_limit,
    output logic                              o_grant_valid,
    output class_t                            o_grant_class,
    output rn_t                               o_grant_rn,
    output retry_idx_t                        o_grant_idx,
    output retry_idx_t                        o_cand_idx        [CLASSES][REQUESTERS],
    output part_t                             o_grant_part
);

  // An age counter must not stop before the most a class with an offer can
  // count while aged (limit 255 plus three other classes), or aged classes
  // would tie and be served by number instead of by age.
  localparam int unsigned RUN_W = 4;
  localparam int unsigned AGE_W = 9;
  localparam int unsigned PAIRS = REQUESTERS * (REQUESTERS - 1) / 2;

  typedef logic [REQUESTERS-1:0] queue_mask_t;
  typedef logic [CLASSES-1:0] class_mask_t;

  // State of the class pick
  typedef struct packed {
    class_t current;
    logic [RUN_W-1:0] run;
    logic [CLASSES-1:0][AGE_W-1:0] age;
  } pick_state_t;

  // Precedence bit of requesters i < j, set while i goes first
  function automatic int pair(input int i, input int j);
    pair = i * REQUESTERS - i * (i + 1) / 2 + (j - i - 1);
  endfunction

  function automatic logic [RUN_W-1:0] weight(input logic [3:0] value);
    weight = (value == '0) ? RUN_W'(1) : value;
  endfunction

  // Aged classes first, the one with the highest count and then the higher
  // class, then the current class while its run is below its weight, then
  // the next class up that has an offer
  function automatic class_t pick_class(input pick_state_t state, input class_mask_t has,
                                        input logic [CLASSES-1:0][3:0] weights,
                                        input logic [7:0] limit);
    class_mask_t aged;
    class_mask_t oldest;
    logic [CLASSES-1:0][CLASSES-1:0] not_younger;
    pick_class  = state.current;
    not_younger = '0;
    for (int c = 0; c < CLASSES; c++) begin
      aged[c] = has[c] && (limit != '0) && (state.age[c] >= AGE_W'(limit));
      for (int d = 0; d < c; d++) begin
        not_younger[c][d] = state.age[c] >= state.age[d];
      end
    end

    // Aged class ahead of every other aged class
    for (int c = 0; c < CLASSES; c++) begin
      oldest[c] = aged[c];
      for (int d = 0; d < CLASSES; d++) begin
        if (d < c) begin
          oldest[c] = oldest[c] && (!aged[d] || not_younger[c][d]);
        end else if (d > c) begin
          oldest[c] = oldest[c] && (!aged[d] || !not_younger[d][c]);
        end
      end
    end

    if (aged != '0) begin
      for (int c = 0; c < CLASSES; c++) begin
        if (oldest[c]) begin
          pick_class = class_t'(c);
        end
      end
    end else if (!(has[state.current] && (state.run < weight(weights[state.current])))) begin
      for (int k = CLASSES; k >= 1; k--) begin
        int next;
        next = int'(state.current) + k;
        if (next >= CLASSES) begin
          next = next - CLASSES;
        end
        if (has[next]) begin
          pick_class = class_t'(next);
        end
      end
    end
  endfunction

  function automatic pick_state_t count_grant(input pick_state_t state, input class_t pick,
                                              input class_mask_t has);
    count_grant = state;
    if (pick == state.current) begin
      if (state.run != '1) begin
        count_grant.run = state.run + 1'b1;
      end
    end else begin
      count_grant.current = pick;
      count_grant.run = RUN_W'(1);
    end
    for (int c = 0; c < CLASSES; c++) begin
      if ((class_t'(c) == pick) || !has[c]) begin
        count_grant.age[c] = '0;
      end else if (state.age[c] != '1) begin
        count_grant.age[c] = state.age[c] + 1'b1;
      end
    end
  endfunction

  // Arbiter state
  queue_mask_t [CLASSES-1:0] last_queue_r;
  logic [CLASSES-1:0][PAIRS-1:0] precede_r;
  pick_state_t class_state_r;
  retry_cand_t [CLASSES-1:0][REQUESTERS-1:0] kept_r;
  retry_cand_t [CLASSES-1:0][REQUESTERS-1:0] patched_r;
  class_mask_t offered_r;
  logic [CLASSES-1:0][3:0] weight_r;
  logic [7:0] age_limit_r;

  // Offers as registered
  retry_cand_t kept_in[CLASSES][REQUESTERS];
  retry_cand_t patched_in[CLASSES][REQUESTERS];
  class_mask_t offered_kept;
  class_mask_t offered_granted;

  // Offers of this cycle
  retry_cand_t cand[CLASSES][REQUESTERS];
  queue_mask_t [CLASSES-1:0] present;
  class_mask_t has;
  class_t pick;
  logic pick_valid;

  // Winners of this cycle
  queue_mask_t [CLASSES-1:0] class_winner_r;
  rn_t [CLASSES-1:0] class_winner_rn_r;
  retry_idx_t [CLASSES-1:0] class_winner_idx_r;
  part_t [CLASSES-1:0] class_winner_part_r;
  class_mask_t class_offers;
  class_mask_t class_admissible;
  class_mask_t class_admissible_after;
  queue_mask_t winner;
  rn_t winner_rn;
  retry_idx_t winner_idx;
  part_t winner_part;
  logic grant;

  // Candidates of the retry queues, as offered and as patched for a grant
  // A granted queue loses exactly its own candidate. Its second offer stands
  // in when the candidate was its first; otherwise an older retry became
  // offerable, and it stays offered only if the skip of this grant allows.
  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      for (int r = 0; r < REQUESTERS; r++) begin
        kept_in[c][r] = i_first[c][r];
        patched_in[c][r] = '0;
        if (i_first[c][r].valid && (i_first[c][r].idx == cand[c][r].idx)) begin
          patched_in[c][r] = i_second[c][r];
          patched_in[c][r].idx = i_second[c][r].idx - 1'b1;
        end else if (i_first[c][r].valid && i_first[c][r].stays &&
                     (i_first[c][r].idx < cand[c][r].idx)) begin
          patched_in[c][r] = i_first[c][r];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CLASSES; c++) begin
      for (int r = 0; r < REQUESTERS; r++) begin
        if (!i_rst_n) begin
          kept_r[c][r].valid    <= 1'b0;
          patched_r[c][r].valid <= 1'b0;
        end else begin
          kept_r[c][r].valid    <= kept_in[c][r].valid;
          patched_r[c][r].valid <= patched_in[c][r].valid;
        end
        kept_r[c][r].stays      <= kept_in[c][r].stays;
        kept_r[c][r].idx        <= kept_in[c][r].idx;
        kept_r[c][r].part_id    <= kept_in[c][r].part_id;
        patched_r[c][r].stays   <= patched_in[c][r].stays;
        patched_r[c][r].idx     <= patched_in[c][r].idx;
        patched_r[c][r].part_id <= patched_in[c][r].part_id;
      end
    end
  end

  // Classes with an offer in the next cycle
  // The queue granted in this cycle offers its patched candidate next. Both
  // are formed from the winner before the grant is known, so that the late
  // grant only selects one of them, and the class pick of the next cycle
  // does not wait for the patch and a 32-way OR.
  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      offered_kept[c] = 1'b0;
      offered_granted[c] = 1'b0;
      for (int r = 0; r < REQUESTERS; r++) begin
        offered_kept[c] = offered_kept[c] || kept_in[c][r].valid;
        offered_granted[c] = offered_granted[c] ||
                             (class_winner_r[c][r] ? patched_in[c][r].valid : kept_in[c][r].valid);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CLASSES; c++) begin
      if (!i_rst_n) begin
        offered_r[c] <= 1'b0;
      end else begin
        offered_r[c] <= (grant && (pick == class_t'(c))) ? offered_granted[c] : offered_kept[c];
      end
    end
  end

  // First offering requester in a class order
  function automatic queue_mask_t first_offer(input queue_mask_t offers,
                                              input logic [PAIRS-1:0] matrix);
    for (int r = 0; r < REQUESTERS; r++) begin
      logic beaten;
      beaten = 1'b0;
      for (int j = 0; j < REQUESTERS; j++) begin
        if (j < r) begin
          beaten = beaten | (offers[j] && matrix[pair(j, r)]);
        end else if (j > r) begin
          beaten = beaten | (offers[j] && !matrix[pair(r, j)]);
        end
      end
      first_offer[r] = offers[r] && !beaten;
    end
  endfunction

  // Winners of the next cycle, without and with a grant of their class now
  queue_mask_t [CLASSES-1:0] kept_offers;
  queue_mask_t [CLASSES-1:0] other_offers;
  queue_mask_t [CLASSES-1:0] kept_first;
  queue_mask_t [CLASSES-1:0] other_first;
  queue_mask_t [CLASSES-1:0] granted_first;
  rn_t [CLASSES-1:0] kept_rn;
  rn_t [CLASSES-1:0] granted_rn;
  retry_idx_t [CLASSES-1:0] kept_idx;
  retry_idx_t [CLASSES-1:0] granted_idx;
  part_t [CLASSES-1:0] kept_part;
  part_t [CLASSES-1:0] granted_part;

  // Least recently granted requester of every class, a cycle ahead
  // A class granted in this cycle offers the patched candidate of its
  // winner next, and the winner goes behind every other requester, so it
  // wins only when no other requester offers. The others keep their order.
  // Both winners are searched beside each other and the late grant picks one.
  for (genvar c = 0; c < CLASSES; c++) begin : g_search
    always_comb begin
      for (int r = 0; r < REQUESTERS; r++) begin
        kept_offers[c][r] = kept_in[c][r].valid;
      end
      other_offers[c] = kept_offers[c] & ~class_winner_r[c];
      kept_first[c] = first_offer(kept_offers[c], precede_r[c]);
      other_first[c] = first_offer(other_offers[c], precede_r[c]);
      granted_first[c] = other_first[c];
      if (other_offers[c] == '0) begin
        for (int r = 0; r < REQUESTERS; r++) begin
          granted_first[c][r] = class_winner_r[c][r] && patched_in[c][r].valid;
        end
      end

      kept_rn[c] = '0;
      kept_idx[c] = '0;
      kept_part[c] = '0;
      granted_rn[c] = '0;
      granted_idx[c] = '0;
      granted_part[c] = '0;
      for (int r = 0; r < REQUESTERS; r++) begin
        retry_idx_t granted_offer_idx;
        part_t granted_offer_part;
        granted_offer_idx = class_winner_r[c][r] ? patched_in[c][r].idx : kept_in[c][r].idx;
        granted_offer_part = class_winner_r[c][r] ? patched_in[c][r].part_id :
                                                    kept_in[c][r].part_id;
        kept_rn[c] = kept_rn[c] | (kept_first[c][r] ? rn_t'(r) : '0);
        kept_idx[c] = kept_idx[c] | (kept_first[c][r] ? kept_in[c][r].idx : '0);
        kept_part[c] = kept_part[c] | (kept_first[c][r] ? kept_in[c][r].part_id : '0);
        granted_rn[c] = granted_rn[c] | (granted_first[c][r] ? rn_t'(r) : '0);
        granted_idx[c] = granted_idx[c] | (granted_first[c][r] ? granted_offer_idx : '0);
        granted_part[c] = granted_part[c] | (granted_first[c][r] ? granted_offer_part : '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CLASSES; c++) begin
      if (!i_rst_n) begin
        class_winner_r[c] <= '0;
        class_winner_rn_r[c] <= '0;
        class_winner_idx_r[c] <= '0;
        class_winner_part_r[c] <= '0;
      end else if (grant && (pick == class_t'(c))) begin
        class_winner_r[c] <= granted_first[c];
        class_winner_rn_r[c] <= granted_rn[c];
        class_winner_idx_r[c] <= granted_idx[c];
        class_winner_part_r[c] <= granted_part[c];
      end else begin
        class_winner_r[c] <= kept_first[c];
        class_winner_rn_r[c] <= kept_rn[c];
        class_winner_idx_r[c] <= kept_idx[c];
        class_winner_part_r[c] <= kept_part[c];
      end
    end
  end

  // Class settings, registered to keep them off the class pick
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      weight_r <= '0;
      age_limit_r <= '0;
    end else begin
      weight_r <= i_class_weight;
      age_limit_r <= i_class_age_limit;
    end
  end

  // Offers of this cycle, with the queue granted last cycle patched
  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      for (int r = 0; r < REQUESTERS; r++) begin
        cand[c][r] = last_queue_r[c][r] ? patched_r[c][r] : kept_r[c][r];
        present[c][r] = cand[c][r].valid;
      end
    end
  end

  // Class by weighted round robin, aged classes first
  assign has = offered_r;
  assign pick_valid = has != '0;
  assign pick = pick_class(class_state_r, has, weight_r, age_limit_r);

  // Admission is checked on the winner only. A winner whose partition stopped
  // being admissible this cycle costs one cycle, after which its queue offers
  // by the new masks. The head decision of the ingress comes last of all, so
  // both masks are checked and the head allocation only selects the result.
  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      class_offers[c] = class_winner_r[c] != '0;
      class_admissible[c] = class_offers[c] && i_admissible[c][class_winner_part_r[c]];
      class_admissible_after[c] = class_offers[c] && i_admissible_after[c][class_winner_part_r[c]];
    end
  end

  assign winner = class_winner_r[pick];
  assign winner_rn = class_winner_rn_r[pick];
  assign winner_idx = class_winner_idx_r[pick];
  assign winner_part = class_winner_part_r[pick];
  assign grant = i_enable && pick_valid &&
                 (i_head_alloc ? class_admissible_after[pick] : class_admissible[pick]);

  assign o_grant_valid = grant;
  assign o_grant_class = pick;
  assign o_grant_rn = winner_rn;
  assign o_grant_idx = winner_idx;
  assign o_grant_part = winner_part;

  // Entry each queue loses if granted, its own candidate. Every queue takes
  // its own copy, because the granted index would fan out to all 128 queues
  // after the class pick.
  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      for (int r = 0; r < REQUESTERS; r++) begin
        o_cand_idx[c][r] = cand[c][r].idx;
      end
    end
  end

  // Granted queue and class pick
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_queue_r  <= '0;
      class_state_r <= '0;
    end else begin
      for (int c = 0; c < CLASSES; c++) begin
        last_queue_r[c] <= (grant && (pick == class_t'(c))) ? winner : '0;
      end
      if (grant) begin
        class_state_r <= count_grant(class_state_r, pick, has);
      end
    end
  end

  // Precedence matrices, reset to requester 0 first and 31 last
  // The winner goes behind every other requester, whether it offered or not.
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CLASSES; c++) begin
      for (int i = 0; i < REQUESTERS; i++) begin
        for (int j = i + 1; j < REQUESTERS; j++) begin
          if (!i_rst_n) begin
            precede_r[c][pair(i, j)] <= 1'b1;
          end else if (grant && (pick == class_t'(c)) && (winner[i] || winner[j])) begin
            precede_r[c][pair(i, j)] <= winner[j];
          end
        end
      end
    end
  end

  function automatic logic precedes(input logic [PAIRS-1:0] matrix, input int i, input int j);
    precedes = (i < j) ? matrix[pair(i, j)] : !matrix[pair(j, i)];
  endfunction

  // Order tracking, in simulation and in the proof
  // Other requesters granted in a class since a requester began to offer,
  // cleared when it is granted or stops offering. Classes aged now, and the
  // classes granted while a class was aged, cleared when it is granted, by a
  // grant while it has no offer or with aging off.
`ifndef SYNTHESIS
  `define AHN_CREDIT_ARB_ORDER_TRACK
`elsif FORMAL
  `define AHN_CREDIT_ARB_ORDER_TRACK
`endif

`ifdef AHN_CREDIT_ARB_ORDER_TRACK
  queue_mask_t [CLASSES-1:0][REQUESTERS-1:0] passed_r;
  class_mask_t aged_check;
  class_mask_t [CLASSES-1:0] class_passed_r;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CLASSES; c++) begin
      for (int r = 0; r < REQUESTERS; r++) begin
        if (!i_rst_n || !present[c][r] || (grant && (pick == class_t'(c)) && winner[r])) begin
          passed_r[c][r] <= '0;
        end else if (grant && (pick == class_t'(c))) begin
          passed_r[c][r] <= passed_r[c][r] | winner;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      aged_check[c] = has[c] && (age_limit_r != '0) &&
                      (class_state_r.age[c] >= AGE_W'(age_limit_r));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CLASSES; c++) begin
      if (!i_rst_n || (grant && ((pick == class_t'(c)) || !has[c] || (age_limit_r == '0)))) begin
        class_passed_r[c] <= '0;
      end else if (grant && aged_check[c]) begin
        class_passed_r[c][pick] <= 1'b1;
      end
    end
  end
  `undef AHN_CREDIT_ARB_ORDER_TRACK
`endif

`ifndef SYNTHESIS
  a_grant_admissible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grant |-> pick_valid && cand[pick][winner_rn].valid &&
      (i_head_alloc ? i_admissible_after[pick][winner_part] : i_admissible[pick][winner_part]));
  for (genvar c = 0; c < CLASSES; c++) begin : g_class_check
    logic [REQUESTERS-1:0] first_in_order;
    always_comb begin
      for (int r = 0; r < REQUESTERS; r++) begin
        first_in_order[r] = 1'b1;
        for (int j = 0; j < REQUESTERS; j++) begin
          if (j != r) begin
            first_in_order[r] = first_in_order[r] && precedes(precede_r[c], r, j);
          end
        end
      end
    end
    a_one_winner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(class_winner_r[c]));
    a_winner_when_offered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (class_winner_r[c] != '0) == (present[c] != '0));
    a_winner_of_offers :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) class_winner_r[c] == first_offer(
        present[c], precede_r[c]
    ));
    a_winner_fields :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      class_winner_r[c] == '0 || (class_winner_r[c][class_winner_rn_r[c]] &&
        cand[c][class_winner_rn_r[c]].idx == class_winner_idx_r[c] &&
        cand[c][class_winner_rn_r[c]].part_id == class_winner_part_r[c]));
    a_has_matches_offers :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) has[c] == (present[c] != '0));
    a_one_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(first_in_order));
    for (genvar d = 0; d < CLASSES; d++) begin : g_other_class_check
      if (d != c) begin : g_pair
        a_aged_first :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(pick_valid && (pick == class_t'(d)) && aged_check[c] && (!aged_check[d] ||
            (class_state_r.age[c] > class_state_r.age[d]) ||
            ((class_state_r.age[c] == class_state_r.age[d]) && (c > d)))));
        a_passed_once_while_aged :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(grant && (pick == class_t'(d)) && aged_check[c] && class_passed_r[c][d]));
      end
    end
    for (genvar r = 0; r < REQUESTERS; r++) begin : g_requester_check
      a_granted_once_while_offered :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(grant && (pick == class_t'(c)) && present[c][r] && !winner[r] &&
          ((passed_r[c][r] & winner) != '0)));
    end
  end
`endif

`ifdef FORMAL
  // The order of each class kept a strict total order
  logic [CLASSES-1:0][REQUESTERS-1:0][REQUESTERS-1:0] formal_ahead;

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      for (int r = 0; r < REQUESTERS; r++) begin
        for (int s = 0; s < REQUESTERS; s++) begin
          formal_ahead[c][r][s] = (r != s) && precedes(precede_r[c], r, s);
        end
      end
    end
  end

  f_class_state :
  assert property (@(posedge i_clk) !i_rst_n || (32'(class_state_r.current) < CLASSES));
  for (genvar c = 0; c < CLASSES; c++) begin : g_formal_class
    f_winner_of_offers :
    assert property (@(posedge i_clk) !i_rst_n || (class_winner_r[c] == first_offer(
        present[c], precede_r[c]
    )));
    f_winner_fields :
    assert property (@(posedge i_clk) !i_rst_n || (class_winner_r[c] == '0) ||
      (class_winner_r[c][class_winner_rn_r[c]] &&
       (cand[c][class_winner_rn_r[c]].idx == class_winner_idx_r[c]) &&
       (cand[c][class_winner_rn_r[c]].part_id == class_winner_part_r[c])));
    for (genvar d = 0; d < CLASSES; d++) begin : g_formal_other_class
      if (d != c) begin : g_pair
        f_aged_first :
        assert property (@(posedge i_clk) !i_rst_n ||
          !(pick_valid && (pick == class_t'(d)) && aged_check[c] && (!aged_check[d] ||
            (class_state_r.age[c] > class_state_r.age[d]) ||
            ((class_state_r.age[c] == class_state_r.age[d]) && (c > d)))));
        f_passed_once_while_aged :
        assert property (@(posedge i_clk) !i_rst_n ||
          !(grant && (pick == class_t'(d)) && aged_check[c] && class_passed_r[c][d]));
        // A class granted ahead of an aged class counts again from zero, so
        // it stays below it. This carries the induction at two classes, where
        // no third class can tie them at the counter's stop.
        f_passed_class_behind :
        assert property (@(posedge i_clk) !i_rst_n || !class_passed_r[c][d] ||
          (class_state_r.age[d] < class_state_r.age[c]));
      end
    end
    for (genvar r = 0; r < REQUESTERS; r++) begin : g_formal_requester
      f_granted_once_while_offered :
      assert property (@(posedge i_clk) !i_rst_n ||
        !(grant && (pick == class_t'(c)) && present[c][r] && !winner[r] &&
          ((passed_r[c][r] & winner) != '0)));
      for (genvar s = 0; s < REQUESTERS; s++) begin : g_formal_other
        if (s != r) begin : g_pair
          f_passed_is_behind :
          assert property (@(posedge i_clk) !i_rst_n ||
            !passed_r[c][r][s] || formal_ahead[c][r][s]);
          for (genvar t = 0; t < REQUESTERS; t++) begin : g_third
            if ((t != r) && (t != s)) begin : g_order
              f_order_transitive :
              assert property (@(posedge i_clk) !i_rst_n ||
                !(formal_ahead[c][r][s] && formal_ahead[c][s][t]) || formal_ahead[c][r][t]);
            end
          end
        end
      end
    end
  end
`endif

endmodule

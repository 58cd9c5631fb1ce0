// Credit arbiter. The retry queues offer the first two retries of every
// requester and class whose partition is within its quota, and we register
// the offers. In the next cycle we patch the queue granted last cycle, pick a
// class by weighted round robin with aging, and take the class winner of a
// two-level round robin: each partition exposes one requester from its own
// pointer, and the class pointer picks among the exposed ones. Every queue's
// candidate is registered twice, as offered and as patched for a grant of
// that queue, so that the patch is a select on the queue's grant flag.
module ahn_credit_arb
  import ahn_pkg::*;
  import ahn_ingress_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  retry_cand_t                      i_first          [NUM_CLASS][NUM_RN],
    input  retry_cand_t                      i_second         [NUM_CLASS][NUM_RN],
    input  part_mask_t                       i_admissible     [NUM_CLASS],
    input  logic                             i_enable,
    input  logic        [NUM_CLASS-1:0][3:0] i_class_weight,
    input  logic        [          7:0]      i_class_age_limit,
    output logic                             o_grant_valid,
    output class_t                           o_grant_class,
    output rn_t                              o_grant_rn,
    output retry_idx_t                       o_grant_idx,
    output part_t                            o_grant_part
);

  localparam int unsigned TURN_W = 4;
  localparam int unsigned AGE_W = 8;

  logic [NUM_CLASS-1:0][NUM_RN-1:0] last_queue_r;
  class_t current_r;
  logic [TURN_W-1:0] turn_r;
  logic [NUM_CLASS-1:0][AGE_W-1:0] age_r;
  rn_t [NUM_CLASS-1:0] class_next_r;
  rn_t [NUM_CLASS-1:0][NUM_PART-1:0] part_next_r;
  retry_cand_t kept_r[NUM_CLASS][NUM_RN];
  retry_cand_t patched_r[NUM_CLASS][NUM_RN];
  logic [NUM_CLASS-1:0] offered_r;
  logic [NUM_CLASS-1:0] single_gone_r;
  logic [NUM_CLASS-1:0][3:0] weight_r;
  logic [AGE_W-1:0] age_limit_r;

  logic [NUM_CLASS-1:0][NUM_RN-1:0] offer_in;
  logic [NUM_CLASS-1:0] offered_in;
  logic [NUM_CLASS-1:0] single_in;
  rn_t [NUM_CLASS-1:0] single_rn_in;
  retry_idx_t [NUM_CLASS-1:0] single_idx_in;

  retry_cand_t kept_in[NUM_CLASS][NUM_RN];
  retry_cand_t patched_in[NUM_CLASS][NUM_RN];
  retry_cand_t cand[NUM_CLASS][NUM_RN];
  logic [NUM_CLASS-1:0][NUM_RN-1:0] cand_admissible;
  logic [NUM_CLASS-1:0][NUM_RN-1:0] present;
  logic [NUM_CLASS-1:0] has;
  logic [NUM_CLASS-1:0] aged;
  class_t pick;
  logic pick_valid;

  logic [NUM_CLASS-1:0][NUM_PART-1:0][NUM_RN-1:0] part_offer;
  logic [NUM_CLASS-1:0][NUM_PART-1:0][NUM_RN-1:0] part_exposed;
  logic [NUM_CLASS-1:0][NUM_PART-1:0] part_offered;
  logic [NUM_CLASS-1:0][NUM_RN-1:0] exposed;
  logic [NUM_CLASS-1:0][NUM_RN-1:0] class_winner;
  rn_t [NUM_CLASS-1:0] class_winner_rn;
  retry_idx_t [NUM_CLASS-1:0] class_winner_idx;
  part_t [NUM_CLASS-1:0] class_winner_part_id;
  logic [NUM_CLASS-1:0] class_admissible;

  logic [NUM_RN-1:0] winner;
  rn_t winner_rn;
  retry_idx_t winner_idx;
  part_t winner_part;
  logic grant;

  function automatic retry_cand_t patch(input retry_cand_t entry, input logic taken,
                                        input logic above);
    patch = entry;
    if (taken) begin
      patch.valid = 1'b0;
    end else if (above) begin
      patch.idx = entry.idx - 1'b1;
    end
  endfunction

  function automatic logic [TURN_W-1:0] weight(input logic [3:0] value);
    weight = (value == '0) ? TURN_W'(1) : value;
  endfunction

  function automatic logic [NUM_RN-1:0] lowest(input logic [NUM_RN-1:0] bits);
    logic [NUM_RN-1:0] below;
    below = bits << 1;
    for (int shift = 1; shift < NUM_RN; shift = shift * 2) begin
      below = below | (below << shift);
    end
    lowest = bits & ~below;
  endfunction

  // First request at or after the pointer, wrapping, as a one-hot vector
  function automatic logic [NUM_RN-1:0] round_robin(input logic [NUM_RN-1:0] request,
                                                    input rn_t next);
    logic [NUM_RN-1:0] upper;
    for (int r = 0; r < NUM_RN; r++) begin
      upper[r] = request[r] && (rn_t'(r) >= next);
    end
    round_robin = (upper != '0) ? lowest(upper) : lowest(request);
  endfunction

  // Candidates of the retry queues, as offered and as patched
  // A granted queue loses exactly its own candidate, so every queue compares
  // its offers with its candidate of this cycle, whichever queue is granted.
  always_comb begin
    for (int c = 0; c < NUM_CLASS; c++) begin
      for (int r = 0; r < NUM_RN; r++) begin
        retry_cand_t first;
        retry_cand_t second;
        kept_in[c][r] = i_first[c][r].valid ? i_first[c][r] : i_second[c][r];
        first = patch(i_first[c][r], i_first[c][r].idx == cand[c][r].idx,
                      i_first[c][r].idx > cand[c][r].idx);
        second = patch(i_second[c][r], i_second[c][r].idx == cand[c][r].idx,
                       i_second[c][r].idx > cand[c][r].idx);
        patched_in[c][r] = first.valid ? first : second;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CLASS; c++) begin
      for (int r = 0; r < NUM_RN; r++) begin
        if (!i_rst_n) begin
          kept_r[c][r].valid    <= 1'b0;
          patched_r[c][r].valid <= 1'b0;
        end else begin
          kept_r[c][r].valid    <= kept_in[c][r].valid;
          patched_r[c][r].valid <= patched_in[c][r].valid;
        end
        kept_r[c][r].idx        <= kept_in[c][r].idx;
        kept_r[c][r].part_id    <= kept_in[c][r].part_id;
        patched_r[c][r].idx     <= patched_in[c][r].idx;
        patched_r[c][r].part_id <= patched_in[c][r].part_id;
      end
    end
  end

  // Class summaries of the offers
  // A class still has an offer after the patch below unless its only offer
  // is the retry granted in this cycle. We find that single offer a cycle
  // ahead, so that the class pick does not wait for the patch and a 32-way OR.
  always_comb begin
    for (int c = 0; c < NUM_CLASS; c++) begin
      logic second_any;
      for (int r = 0; r < NUM_RN; r++) begin
        offer_in[c][r] = i_first[c][r].valid;
      end
      offered_in[c] = |offer_in[c];
      single_rn_in[c] = '0;
      single_idx_in[c] = '0;
      second_any = 1'b0;
      for (int r = 0; r < NUM_RN; r++) begin
        single_rn_in[c] = single_rn_in[c] | (offer_in[c][r] ? rn_t'(r) : '0);
        single_idx_in[c] = single_idx_in[c] | (offer_in[c][r] ? i_first[c][r].idx : '0);
        second_any = second_any | i_second[c][r].valid;
      end
      single_in[c] = offered_in[c] && ((offer_in[c] & (offer_in[c] - 1'b1)) == '0) && !second_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offered_r <= '0;
      single_gone_r <= '0;
    end else begin
      offered_r <= offered_in;
      for (int c = 0; c < NUM_CLASS; c++) begin
        single_gone_r[c] <= grant && (pick == class_t'(c)) && single_in[c] &&
                            (single_rn_in[c] == winner_rn) && (single_idx_in[c] == winner_idx);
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

  // Patch the queue granted last cycle
  // The partition of a requester is checked against the admission masks here,
  // beside the search, so that the winner only selects the result.
  always_comb begin
    for (int c = 0; c < NUM_CLASS; c++) begin
      for (int r = 0; r < NUM_RN; r++) begin
        cand[c][r] = last_queue_r[c][r] ? patched_r[c][r] : kept_r[c][r];
        present[c][r] = cand[c][r].valid;
        cand_admissible[c][r] = i_admissible[c][cand[c][r].part_id];
      end
      has[c] = offered_r[c] && !single_gone_r[c];
    end
  end

  // Class by weighted round robin, aged classes first
  always_comb begin
    for (int c = 0; c < NUM_CLASS; c++) begin
      aged[c] = has[c] && (age_limit_r != '0) && (age_r[c] >= age_limit_r);
    end
    pick_valid = |has;
    pick = current_r;
    if (|aged) begin
      for (int c = 0; c < NUM_CLASS; c++) begin
        if (aged[c]) begin
          pick = class_t'(c);
        end
      end
    end else if (!(has[current_r] && (turn_r < weight(weight_r[current_r])))) begin
      for (int k = NUM_CLASS; k >= 1; k--) begin
        if (has[current_r+class_t'(k)]) begin
          pick = current_r + class_t'(k);
        end
      end
    end
  end

  // Exposed requester of every partition, from the partition's own pointer
  // The search runs for all four classes beside the class pick, so that the
  // pick only selects a finished winner.
  for (genvar c = 0; c < NUM_CLASS; c++) begin : g_search
    for (genvar p = 0; p < NUM_PART; p++) begin : g_part
      always_comb begin
        for (int r = 0; r < NUM_RN; r++) begin
          part_offer[c][p][r] = last_queue_r[c][r] ?
              patched_r[c][r].valid && (patched_r[c][r].part_id == part_t'(p)) :
              kept_r[c][r].valid && (kept_r[c][r].part_id == part_t'(p));
        end
        part_offered[c][p] = |part_offer[c][p];
        part_exposed[c][p] = round_robin(part_offer[c][p], part_next_r[c][p]);
      end
    end

    // Class winner among the exposed requesters, from the class pointer
    // Fields are read from the one-hot winner by OR, so that no 32-step
    // priority chain follows the search.
    always_comb begin
      exposed[c] = '0;
      for (int p = 0; p < NUM_PART; p++) begin
        exposed[c] = exposed[c] | part_exposed[c][p];
      end
      class_winner[c] = round_robin(exposed[c], class_next_r[c]);
      class_winner_rn[c] = '0;
      class_winner_idx[c] = '0;
      class_winner_part_id[c] = '0;
      for (int r = 0; r < NUM_RN; r++) begin
        class_winner_rn[c] = class_winner_rn[c] | (class_winner[c][r] ? rn_t'(r) : '0);
        class_winner_idx[c] = class_winner_idx[c] | (class_winner[c][r] ? cand[c][r].idx : '0);
        class_winner_part_id[c] = class_winner_part_id[c] |
                                  (class_winner[c][r] ? cand[c][r].part_id : '0);
      end
      class_admissible[c] = |(class_winner[c] & cand_admissible[c]);
    end
  end

  // Admission is checked on the winner only, so that the late admission masks
  // stay off the search. A winner whose partition stopped being admissible
  // this cycle costs one cycle, after which its queue offers by the new masks.
  assign winner = class_winner[pick];
  assign winner_rn = class_winner_rn[pick];
  assign winner_idx = class_winner_idx[pick];
  assign winner_part = class_winner_part_id[pick];
  assign grant = i_enable && pick_valid && class_admissible[pick];

  assign o_grant_valid = grant;
  assign o_grant_class = pick;
  assign o_grant_rn = winner_rn;
  assign o_grant_idx = winner_idx;
  assign o_grant_part = winner_part;

  // Arbiter state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_queue_r <= '0;
      current_r    <= '0;
      turn_r       <= '0;
      age_r        <= '0;
      class_next_r <= '0;
      part_next_r  <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASS; c++) begin
        last_queue_r[c] <= (grant && (pick == class_t'(c))) ? winner : '0;
      end
      if (grant) begin
        class_next_r[pick] <= winner_rn + 1'b1;
        for (int p = 0; p < NUM_PART; p++) begin
          if (part_offered[pick][p]) begin
            part_next_r[pick][p] <= winner_rn + 1'b1;
          end
        end
        if (pick == current_r) begin
          if (turn_r != '1) begin
            turn_r <= turn_r + 1'b1;
          end
        end else begin
          current_r <= pick;
          turn_r    <= TURN_W'(1);
        end
        for (int c = 0; c < NUM_CLASS; c++) begin
          if ((class_t'(c) == pick) || !has[c]) begin
            age_r[c] <= '0;
          end else if (age_r[c] != '1) begin
            age_r[c] <= age_r[c] + 1'b1;
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_grant_admissible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grant |-> pick_valid && cand[pick][winner_rn].valid && i_admissible[pick][winner_part]);
  for (genvar c = 0; c < NUM_CLASS; c++) begin : g_class_check
    a_one_winner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(class_winner[c]));
    a_winner_when_offered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (class_winner[c] != '0) == (present[c] != '0));
    a_has_matches_offers :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) has[c] == |present[c]);
    for (genvar p = 0; p < NUM_PART; p++) begin : g_part_check
      a_one_exposed :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(part_exposed[c][p]));
    end
  end
`endif

endmodule

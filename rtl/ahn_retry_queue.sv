// Waiting retries of one requester and class, oldest first
module ahn_retry_queue
  import ahn_pkg::*;
  import ahn_ingress_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_push,
    input  part_t        i_push_part,
    input  logic         i_remove,
    input  retry_idx_t   i_remove_idx,
    input  part_mask_t   i_admissible,
    output retry_count_t o_count,
    output retry_cand_t  o_first,
    output retry_cand_t  o_second
);

  part_t [RETRY_DEPTH-1:0] part_r;
  retry_count_t count_r;
  logic [BYPASS_W-1:0] bypass_r;

  part_t [RETRY_DEPTH-1:0] part_kept;
  part_t [RETRY_DEPTH-1:0] part_removed;
  part_t [RETRY_DEPTH-1:0] part_nxt;
  logic [RETRY_DEPTH-1:0] eligible;
  logic [RETRY_DEPTH-1:0] eligible_rest;
  logic exhausted;
  logic second_allowed;
  retry_cand_t first;
  retry_cand_t second;

  // Remove closes the gap, push appends behind the survivors
  // Both outcomes are formed beforehand and the remove, which follows the
  // late grant, only selects one.
  always_comb begin
    part_kept = part_r;
    part_removed = part_r;
    for (int i = 0; i < RETRY_DEPTH - 1; i++) begin
      if (RETRY_IDX_W'(i) >= i_remove_idx) begin
        part_removed[i] = part_r[i+1];
      end
    end
    if (i_push) begin
      part_kept[retry_idx_t'(count_r)] = i_push_part;
      part_removed[retry_idx_t'(count_r-1'b1)] = i_push_part;
    end
    part_nxt = i_remove ? part_removed : part_kept;
  end

  always_ff @(posedge i_clk) begin
    if (i_push || i_remove) begin
      part_r <= part_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      if (i_push && !i_remove) begin
        count_r <= count_r + 1'b1;
      end else if (i_remove && !i_push) begin
        count_r <= count_r - 1'b1;
      end
    end
  end

  // Grants of younger retries while the oldest waits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bypass_r <= '0;
    end else if (i_remove) begin
      if (i_remove_idx == '0) begin
        bypass_r <= '0;
      end else if (!exhausted) begin
        bypass_r <= bypass_r + 1'b1;
      end
    end
  end

  assign o_count   = count_r;
  assign exhausted = bypass_r == BYPASS_W'(BYPASS_GRANTS);

  // Oldest entry whose partition passes its quota rules, or only the very
  // oldest once the skips are used up. The second offer is the one to make
  // after the first is granted.
  always_comb begin
    for (int i = 0; i < RETRY_DEPTH; i++) begin
      eligible[i] = (retry_count_t'(i) < count_r) && i_admissible[part_r[i]];
    end

    first = '0;
    if (exhausted) begin
      first.valid = eligible[0];
    end else begin
      for (int i = RETRY_DEPTH - 1; i >= 0; i--) begin
        if (eligible[i]) begin
          first.valid = 1'b1;
          first.idx   = RETRY_IDX_W'(i);
        end
      end
    end
    first.part_id = part_r[first.idx];
    first.stays = (first.idx == '0) || (32'(bypass_r) + 1 < BYPASS_GRANTS);

    second_allowed = first.valid && first.stays;
    eligible_rest = '0;
    for (int i = 0; i < RETRY_DEPTH; i++) begin
      eligible_rest[i] = eligible[i] && (RETRY_IDX_W'(i) > first.idx);
    end
    second = '0;
    for (int i = RETRY_DEPTH - 1; i >= 0; i--) begin
      if (eligible_rest[i]) begin
        second.valid = second_allowed;
        second.idx   = RETRY_IDX_W'(i);
      end
    end
    second.part_id = part_r[second.idx];
    second.stays   = 1'b1;
  end

  // The credit arbiter registers the candidates
  assign o_first  = first;
  assign o_second = second;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> (count_r < retry_count_t'(RETRY_DEPTH)) || i_remove);
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_remove |-> count_r != '0);
  a_remove_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_remove |-> retry_count_t'(i_remove_idx) < count_r);
  a_exhausted_offers_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exhausted && first.valid |-> first.idx == '0);
`endif

endmodule

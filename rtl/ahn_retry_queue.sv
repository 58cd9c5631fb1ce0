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

  part_t [RETRY_DEPTH-1:0] part_nxt;
  retry_idx_t push_slot;
  logic [RETRY_DEPTH-1:0] eligible;
  logic [RETRY_DEPTH-1:0] eligible_rest;
  retry_cand_t first;
  retry_cand_t second;

  // Remove closes the gap, push appends behind the survivors
  always_comb begin
    part_nxt = part_r;
    if (i_remove) begin
      for (int i = 0; i < RETRY_DEPTH - 1; i++) begin
        if (RETRY_IDX_W'(i) >= i_remove_idx) begin
          part_nxt[i] = part_r[i+1];
        end
      end
    end
    push_slot = retry_idx_t'(count_r - retry_count_t'(i_remove));
    if (i_push) begin
      part_nxt[push_slot] = i_push_part;
    end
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
      count_r <= count_r + retry_count_t'(i_push) - retry_count_t'(i_remove);
    end
  end

  assign o_count = count_r;

  // First two entries whose partition can be admitted
  always_comb begin
    for (int i = 0; i < RETRY_DEPTH; i++) begin
      eligible[i] = (retry_count_t'(i) < count_r) && i_admissible[part_r[i]];
    end

    first = '0;
    for (int i = RETRY_DEPTH - 1; i >= 0; i--) begin
      if (eligible[i]) begin
        first.valid = 1'b1;
        first.idx   = RETRY_IDX_W'(i);
      end
    end
    first.part_id            = part_r[first.idx];

    eligible_rest            = eligible;
    eligible_rest[first.idx] = 1'b0;
    second                   = '0;
    for (int i = RETRY_DEPTH - 1; i >= 0; i--) begin
      if (eligible_rest[i]) begin
        second.valid = 1'b1;
        second.idx   = RETRY_IDX_W'(i);
      end
    end
    second.part_id = part_r[second.idx];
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
`endif

endmodule

// Line state of the data buffer write side. Every line keeps one byte mask
// per source rank (requester, snoop, memory), the beats of write data and of
// memory data already taken, and the node ID of its requester and whether
// that request sends copyback data. An allocation
// or a back-invalidation clear empties the line, and a new snoop round
// empties its snoop mask.
module ahn_databuf_masks
  import ahn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Line clears
    input logic  i_alloc_valid,
    input id_t   i_alloc_id,
    input node_t i_alloc_src_id,
    input logic  i_alloc_copyback,
    input logic  i_binv_clear_valid,
    input id_t   i_binv_clear_id,

    // Sources still expected per line
    input id_mask_t i_expect_req_data,
    input id_mask_t i_expect_snp_data,
    input id_mask_t i_expect_mem_data,

    // Bytes written, from write stage 1
    input logic i_set_req,
    input logic i_set_snp,
    input logic i_set_mem,
    input id_t  i_set_id,
    input logic i_set_beat,
    input be_t  i_set_be,

    // Beats taken, as they enter write stage 1
    input logic i_seen_req,
    input logic i_seen_mem,
    input id_t  i_seen_id,
    input logic i_seen_beat,

    output line_mask_t [NUM_ID-1:0]            o_req_mask,
    output line_mask_t [NUM_ID-1:0]            o_snp_mask,
    output line_mask_t [NUM_ID-1:0]            o_mem_mask,
    output logic       [NUM_ID-1:0][BEATS-1:0] o_req_seen,
    output logic       [NUM_ID-1:0][BEATS-1:0] o_mem_seen,
    output node_t      [NUM_ID-1:0]            o_requester,
    output logic       [NUM_ID-1:0]            o_copyback
);

  line_mask_t [NUM_ID-1:0]            req_mask_r;
  line_mask_t [NUM_ID-1:0]            snp_mask_r;
  line_mask_t [NUM_ID-1:0]            mem_mask_r;
  line_mask_t [NUM_ID-1:0]            req_mask_nxt;
  line_mask_t [NUM_ID-1:0]            snp_mask_nxt;
  line_mask_t [NUM_ID-1:0]            mem_mask_nxt;
  id_mask_t                           line_clear;
  id_mask_t                           expect_snp_r;
  id_mask_t                           snp_round_open;
  logic       [NUM_ID-1:0][BEATS-1:0] req_seen_r;
  logic       [NUM_ID-1:0][BEATS-1:0] mem_seen_r;
  node_t      [NUM_ID-1:0]            requester_r;
  logic       [NUM_ID-1:0]            copyback_r;

  // Clears
  always_comb begin
    for (int line = 0; line < NUM_ID; line++) begin
      line_clear[line] = (i_alloc_valid && (i_alloc_id == id_t'(line))) ||
                         (i_binv_clear_valid && (i_binv_clear_id == id_t'(line)));
    end
  end

  // The snoop mask keeps the bytes of the latest snoop round only. The
  // follow-up after a lost dirty line writes just the bytes it returned, and
  // the first round's bytes must not widen that write.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_snp_r <= '0;
    end else begin
      expect_snp_r <= i_expect_snp_data;
    end
  end

  assign snp_round_open = i_expect_snp_data & ~expect_snp_r;

  // Byte masks
  always_comb begin
    for (int line = 0; line < NUM_ID; line++) begin
      req_mask_nxt[line] = line_clear[line] ? '0 : req_mask_r[line];
      snp_mask_nxt[line] = (line_clear[line] || snp_round_open[line]) ? '0 : snp_mask_r[line];
      mem_mask_nxt[line] = line_clear[line] ? '0 : mem_mask_r[line];
      if (i_set_id == id_t'(line)) begin
        if (i_set_req) begin
          req_mask_nxt[line][i_set_beat*BE_W+:BE_W] |= i_set_be;
        end
        if (i_set_snp) begin
          snp_mask_nxt[line][i_set_beat*BE_W+:BE_W] |= i_set_be;
        end
        if (i_set_mem) begin
          mem_mask_nxt[line][i_set_beat*BE_W+:BE_W] |= i_set_be;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_mask_r <= '0;
      snp_mask_r <= '0;
      mem_mask_r <= '0;
    end else begin
      req_mask_r <= req_mask_nxt;
      snp_mask_r <= snp_mask_nxt;
      mem_mask_r <= mem_mask_nxt;
    end
  end

  // Beats seen per line while its source is expected
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_seen_r <= '0;
      mem_seen_r <= '0;
    end else begin
      for (int line = 0; line < NUM_ID; line++) begin
        for (int beat = 0; beat < BEATS; beat++) begin
          logic hit;

          hit = (i_seen_id == id_t'(line)) && (i_seen_beat == 1'(beat));
          if (hit && i_seen_req) begin
            req_seen_r[line][beat] <= 1'b1;
          end else if (line_clear[line] || !i_expect_req_data[line]) begin
            req_seen_r[line][beat] <= 1'b0;
          end
          if (hit && i_seen_mem) begin
            mem_seen_r[line][beat] <= 1'b1;
          end else if (line_clear[line] || !i_expect_mem_data[line]) begin
            mem_seen_r[line][beat] <= 1'b0;
          end
        end
      end
    end
  end

  // Requester and its kind of write data
  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      requester_r[i_alloc_id] <= i_alloc_src_id;
      copyback_r[i_alloc_id]  <= i_alloc_copyback;
    end
  end

  assign o_req_mask  = req_mask_r;
  assign o_snp_mask  = snp_mask_r;
  assign o_mem_mask  = mem_mask_r;
  assign o_req_seen  = req_seen_r;
  assign o_mem_seen  = mem_seen_r;
  assign o_requester = requester_r;
  assign o_copyback  = copyback_r;

`ifndef SYNTHESIS
  logic masks_grow;

  always_comb begin
    masks_grow = 1'b1;
    for (int line = 0; line < NUM_ID; line++) begin
      if (!line_clear[line]) begin
        masks_grow &= ((req_mask_nxt[line] & req_mask_r[line]) == req_mask_r[line]);
        masks_grow &= snp_round_open[line] ||
            ((snp_mask_nxt[line] & snp_mask_r[line]) == snp_mask_r[line]);
        masks_grow &= ((mem_mask_nxt[line] & mem_mask_r[line]) == mem_mask_r[line]);
      end
    end
  end

  a_set_one_rank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_set_req, i_set_snp, i_set_mem}
  ));
  a_masks_grow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) masks_grow);

  // No beat of the previous round is still being merged
  a_snp_round_open_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_set_snp |-> !snp_round_open[i_set_id]);
`endif

endmodule

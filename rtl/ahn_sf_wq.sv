// Filter write queue with the recently drained writes kept for the S3 bypass
module ahn_sf_wq
  import ahn_pkg::*;
  import ahn_sf_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_flush,
    input  logic                                 i_hold,
    input  logic                                 i_push,
    input  sf_write_t                            i_push_write,
    input  sf_word_t                             i_push_word,
    input  logic                                 i_read_valid,
    input  logic                                 i_read_bank,
    output logic                                 o_drain_valid,
    output sf_write_t                            o_drain_write,
    output sf_word_t                             o_drain_word,
    output logic                                 o_full,
    output logic                                 o_empty,
    output logic                                 o_head_bank,
    output sf_write_t [SF_WRITE_QUEUE_DEPTH-1:0] o_pending,
    output sf_write_t [    SF_DRAIN_VISIBLE-1:0] o_drained
);

  localparam int unsigned DEPTH = SF_WRITE_QUEUE_DEPTH;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  sf_write_t [DEPTH-1:0] write_r;
  sf_write_t [DEPTH-1:0] write_nxt;
  sf_word_t [DEPTH-1:0] word_r;
  sf_word_t [DEPTH-1:0] word_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic [COUNT_W-1:0] slot;
  sf_write_t [SF_DRAIN_VISIBLE-1:0] drained_r;
  logic drain;

  // Drain to a bank that S1 leaves idle
  assign o_head_bank = write_r[0].set[SF_BANK_BIT-SF_SET_LSB];
  assign drain = write_r[0].valid && !i_hold && !(i_read_valid && (i_read_bank == o_head_bank));

  assign o_drain_valid = drain;
  assign o_drain_write = write_r[0];
  assign o_drain_word = word_r[0];

  // Shift on drain, append behind the last entry
  always_comb begin
    write_nxt = write_r;
    word_nxt  = word_r;
    if (drain) begin
      for (int unsigned index = 0; index < DEPTH; index++) begin
        if (index + 1 < DEPTH) begin
          write_nxt[index] = write_r[index+1];
          word_nxt[index]  = word_r[index+1];
        end else begin
          write_nxt[index] = '0;
          word_nxt[index]  = '0;
        end
      end
    end

    slot = count_r - COUNT_W'(drain);
    count_nxt = slot;
    if (i_push) begin
      for (int unsigned index = 0; index < DEPTH; index++) begin
        if (slot == COUNT_W'(index)) begin
          write_nxt[index] = i_push_write;
          write_nxt[index].valid = 1'b1;
          word_nxt[index] = i_push_word;
        end
      end
      count_nxt = slot + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      write_r   <= '0;
      count_r   <= '0;
      drained_r <= '0;
    end else begin
      write_r   <= write_nxt;
      count_r   <= count_nxt;
      drained_r <= {drained_r[SF_DRAIN_VISIBLE-2:0], drain ? write_r[0] : sf_write_t'('0)};
    end
  end

  always_ff @(posedge i_clk) begin
    word_r <= word_nxt;
  end

  assign o_full = (count_r == COUNT_W'(DEPTH));
  assign o_empty = (count_r == '0);
  assign o_pending = write_r;
  assign o_drained = drained_r;

`ifndef SYNTHESIS
  int unsigned valid_count;

  always_comb begin
    valid_count = 0;
    for (int unsigned index = 0; index < DEPTH; index++) begin
      valid_count += int'(write_r[index].valid);
    end
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (!o_full || drain));
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));
  a_valid_matches_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_count == int'(count_r));
  a_full_drains :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_full && !i_hold) |-> drain);
`endif

endmodule

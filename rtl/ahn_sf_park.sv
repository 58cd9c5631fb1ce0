// Parked filter lookups: each waits on back-invalidation slots and replays
// when they retire. Partitions below their minimum quota go first, then age
// order. A replayed lookup keeps its entry (and its age) until it is
// answered, so a lookup that has to park again never needs a new entry.
module ahn_sf_park
  import ahn_pkg::*;
  import ahn_sf_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_park_valid,
    input  logic                    i_park_replay,
    input  sf_park_t                i_park_index,
    input  sf_req_t                 i_park_req,
    input  logic     [NUM_BINV-1:0] i_park_wait,
    input  logic                    i_park_wait_any,
    input  logic                    i_done_valid,
    input  sf_park_t                i_done_index,
    input  logic     [NUM_BINV-1:0] i_retire,
    input  logic     [SF_BANKS-1:0] i_bank_ok,
    input  logic                    i_replay_take,
    output logic                    o_replay_valid,
    output sf_park_t                o_replay_index,
    output sf_req_t                 o_replay_req,
    output logic     [ SF_PARK_W:0] o_free_count
);

  localparam int unsigned DEPTH = SF_PARK_DEPTH;

  logic [DEPTH-1:0] valid_r;
  logic [DEPTH-1:0] inflight_r;
  logic [DEPTH-1:0][NUM_BINV-1:0] wait_r;
  logic [DEPTH-1:0] wait_any_r;
  sf_req_t [DEPTH-1:0] req_r;
  logic [DEPTH-1:0][DEPTH-1:0] older_r;

  logic [DEPTH-1:0] ready;
  logic [SF_BANKS:0][DEPTH-1:0] candidate;
  logic [SF_BANKS:0][DEPTH-1:0] preferred;
  logic [SF_BANKS:0][DEPTH-1:0] group_pick;
  logic [DEPTH-1:0] pick;
  sf_park_t [SF_BANKS:0] group_index;
  sf_req_t [SF_BANKS:0] group_req;
  logic [SF_BANKS:0] group_select;
  sf_park_t free_index;
  sf_park_t target;
  logic [NUM_BINV-1:0] wait_in;
  logic wait_any_in;
  logic any_retire;

  assign any_retire = |i_retire;

  // Ready entries, all of them and those of each bank. The write queue blocks
  // at most one bank and its state arrives late, so we pick in all three groups
  // and choose one at the end.
  always_comb begin
    for (int unsigned index = 0; index < DEPTH; index++) begin
      ready[index] = valid_r[index] && !inflight_r[index] && (wait_r[index] == '0) && !wait_any_r[index];
      candidate[SF_BANKS][index] = ready[index];
      for (int unsigned bank = 0; bank < SF_BANKS; bank++) begin
        candidate[bank][index] = ready[index]
            && (req_r[index].line[SF_BANK_BIT-LINE_OFFSET_W] == 1'(bank));
      end
    end
  end

  // Below-minimum partitions first, then the oldest
  always_comb begin
    for (int unsigned group = 0; group <= SF_BANKS; group++) begin
      preferred[group] = candidate[group];
      for (int unsigned index = 0; index < DEPTH; index++) begin
        if (candidate[group][index] && req_r[index].below_min) begin
          preferred[group] = '0;
        end
      end
      for (int unsigned index = 0; index < DEPTH; index++) begin
        if (candidate[group][index] && req_r[index].below_min) begin
          preferred[group][index] = 1'b1;
        end
      end

      for (int unsigned index = 0; index < DEPTH; index++) begin
        group_pick[group][index] = preferred[group][index];
        for (int unsigned other = 0; other < DEPTH; other++) begin
          if ((other != index) && preferred[group][other] && !older_r[index][other]) begin
            group_pick[group][index] = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned group = 0; group <= SF_BANKS; group++) begin
      group_index[group] = '0;
      group_req[group]   = '0;
      for (int unsigned index = 0; index < DEPTH; index++) begin
        group_index[group] |= SF_PARK_W'(index) & {SF_PARK_W{group_pick[group][index]}};
        group_req[group] |= req_r[index] & {$bits(sf_req_t) {group_pick[group][index]}};
      end
    end
  end

  always_comb begin
    group_select = '0;
    if (&i_bank_ok) begin
      group_select[SF_BANKS] = 1'b1;
    end else begin
      group_select[SF_BANKS-1:0] = i_bank_ok;
    end
  end

  always_comb begin
    pick = '0;
    o_replay_index = '0;
    o_replay_req = '0;
    for (int unsigned group = 0; group <= SF_BANKS; group++) begin
      pick |= group_pick[group] & {DEPTH{group_select[group]}};
      o_replay_index |= group_index[group] & {SF_PARK_W{group_select[group]}};
      o_replay_req |= group_req[group] & {$bits(sf_req_t) {group_select[group]}};
    end
  end

  assign o_replay_valid = |pick;

  // Lowest free entry for a new park
  always_comb begin
    free_index = '0;
    for (int signed index = DEPTH - 1; index >= 0; index--) begin
      if (!valid_r[index]) begin
        free_index = SF_PARK_W'(index);
      end
    end
  end

  always_comb begin
    o_free_count = '0;
    for (int unsigned index = 0; index < DEPTH; index++) begin
      o_free_count = o_free_count + (SF_PARK_W + 1)'(!valid_r[index]);
    end
  end

  // A retire in the parking cycle already counts
  assign target = i_park_replay ? i_park_index : free_index;
  assign wait_in = i_park_wait & ~i_retire;
  assign wait_any_in = i_park_wait_any && !any_retire;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      inflight_r <= '0;
      wait_r <= '0;
      wait_any_r <= '0;
    end else begin
      for (int unsigned index = 0; index < DEPTH; index++) begin
        wait_r[index] <= wait_r[index] & ~i_retire;
        if (any_retire) begin
          wait_any_r[index] <= 1'b0;
        end
      end

      if (i_replay_take) begin
        inflight_r[o_replay_index] <= 1'b1;
      end

      if (i_done_valid) begin
        valid_r[i_done_index] <= 1'b0;
        inflight_r[i_done_index] <= 1'b0;
      end

      if (i_park_valid) begin
        valid_r[target] <= 1'b1;
        inflight_r[target] <= 1'b0;
        wait_r[target] <= wait_in;
        wait_any_r[target] <= wait_any_in;
      end
    end
  end

  // Request and age order
  always_ff @(posedge i_clk) begin
    if (i_park_valid && !i_park_replay) begin
      req_r[free_index] <= i_park_req;
      for (int unsigned other = 0; other < DEPTH; other++) begin
        older_r[free_index][other] <= 1'b0;
        older_r[other][free_index] <= valid_r[other];
      end
    end
  end

`ifndef SYNTHESIS
  a_room_to_park :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_park_valid && !i_park_replay) |-> (valid_r != '1));
  a_replay_entry_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_park_valid && i_park_replay) |-> (valid_r[i_park_index] && inflight_r[i_park_index]));
  a_done_entry_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_valid |-> (valid_r[i_done_index] && inflight_r[i_done_index]));
  a_one_replay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pick));
  a_take_needs_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_replay_take |-> o_replay_valid);
`endif

endmodule

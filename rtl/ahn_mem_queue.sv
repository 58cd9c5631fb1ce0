// Memory request queue
//
// A waiting memory request is a pending bit on its ID with the request kept
// beside it. An age matrix records, for every pair of waiting IDs, which one
// arrived first, so the oldest of any eligible subset is found in one cycle
// without a search. The eligible mask is where a scheduler chooses which IDs
// may go. A request that the port sends in the cycle it arrives is stored for
// its line but never becomes pending.
module ahn_mem_queue
  import ahn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic     i_push_valid,
    input mem_req_t i_push,
    input logic     i_push_direct,

    input  id_mask_t i_eligible,
    output id_mask_t o_pending,
    output logic     o_pick_valid,
    output id_t      o_pick_id,
    output mem_req_t o_pick,
    input  logic     i_pop,

    // Stored requests, kept after the pop until the ID is pushed again
    input  id_t      i_line_id,
    output line_t    o_line,
    input  id_t      i_request_id,
    output mem_req_t o_request
);

  localparam int unsigned PAIRS = NUM_ID * (NUM_ID - 1) / 2;

  // Bit of the pair (row, column) for column < row. It is set when the column
  // ID arrived before the row ID.
  function automatic int unsigned pair_index(input int unsigned row, input int unsigned column);
    pair_index = row * (row - 1) / 2 + column;
  endfunction

  id_mask_t              pending_r;
  mem_req_t [NUM_ID-1:0] request_r;
  logic     [ PAIRS-1:0] older_r;
  id_mask_t              push_hit;
  id_mask_t              wait_hit;
  id_mask_t              eligible;
  id_mask_t              oldest;

  always_comb begin
    for (int id = 0; id < NUM_ID; id++) begin
      push_hit[id] = i_push_valid && (i_push.id == id_t'(id));
      wait_hit[id] = push_hit[id] && !i_push_direct;
    end
  end

  // Pending bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      for (int id = 0; id < NUM_ID; id++) begin
        if (wait_hit[id]) begin
          pending_r[id] <= 1'b1;
        end else if (i_pop && (o_pick_id == id_t'(id))) begin
          pending_r[id] <= 1'b0;
        end
      end
    end
  end

  // Requests
  always_ff @(posedge i_clk) begin
    for (int id = 0; id < NUM_ID; id++) begin
      if (push_hit[id]) begin
        request_r[id] <= i_push;
      end
    end
  end

  // Age matrix. A new ID is younger than every ID already waiting. Pairs with
  // an idle ID hold stale values, which the pick masks out.
  for (genvar row = 1; row < NUM_ID; row++) begin : g_age_row
    for (genvar column = 0; column < row; column++) begin : g_age_column
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          older_r[pair_index(row, column)] <= 1'b0;
        end else if (wait_hit[row]) begin
          older_r[pair_index(row, column)] <= 1'b1;
        end else if (wait_hit[column]) begin
          older_r[pair_index(row, column)] <= 1'b0;
        end
      end
    end
  end

  // Oldest eligible
  assign eligible = pending_r & i_eligible;

  for (genvar row = 0; row < NUM_ID; row++) begin : g_pick
    id_mask_t arrived_before;

    for (genvar column = 0; column < NUM_ID; column++) begin : g_column
      if (column < row) begin : g_lower
        assign arrived_before[column] = older_r[pair_index(row, column)];
      end else if (column > row) begin : g_upper
        assign arrived_before[column] = !older_r[pair_index(column, row)];
      end else begin : g_self
        assign arrived_before[column] = 1'b0;
      end
    end

    assign oldest[row] = eligible[row] && ((eligible & arrived_before) == '0);
  end

  always_comb begin
    o_pick_id = '0;
    o_pick = '0;
    for (int id = 0; id < NUM_ID; id++) begin
      if (oldest[id]) begin
        o_pick_id |= id_t'(id);
        o_pick |= request_r[id];
      end
    end
  end

  assign o_pick_valid = (eligible != '0);
  assign o_pending = pending_r;
  assign o_line = request_r[i_line_id].line;
  assign o_request = request_r[i_request_id];

`ifndef SYNTHESIS
  a_push_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push_valid |-> !pending_r[i_push.id]);
  a_push_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push_valid |-> (i_push.id < id_t'(NUM_ID)));
  a_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(oldest));
  a_pick_when_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (eligible != '0) |-> $onehot(oldest));
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_pick_valid);
  a_pop_not_pushed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pop && i_push_valid |-> (i_push.id != o_pick_id));
  a_direct_not_popped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push_valid && i_push_direct |-> !i_pop);
`endif

endmodule

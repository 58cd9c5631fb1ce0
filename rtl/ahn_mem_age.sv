// Age order of the waiting memory requests
//
// An age matrix records, for every pair of waiting IDs, which one arrived
// first, so the oldest of any eligible subset is found in one cycle without a
// search. An arriving ID is younger than every ID already waiting.
module ahn_mem_age
  import ahn_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  id_mask_t i_arrive,
    input  id_mask_t i_eligible,
    output id_mask_t o_oldest
);

  localparam int unsigned PAIRS = NUM_ID * (NUM_ID - 1) / 2;

  // Bit of the pair (row, column) for column < row. It is set when the column
  // ID arrived before the row ID.
  function automatic int unsigned pair_index(input int unsigned row, input int unsigned column);
    pair_index = row * (row - 1) / 2 + column;
  endfunction

  logic [PAIRS-1:0] older_r;

  // Pairs with an idle ID hold stale values, which the eligible mask hides
  for (genvar row = 1; row < NUM_ID; row++) begin : g_age_row
    for (genvar column = 0; column < row; column++) begin : g_age_column
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          older_r[pair_index(row, column)] <= 1'b0;
        end else if (i_arrive[row]) begin
          older_r[pair_index(row, column)] <= 1'b1;
        end else if (i_arrive[column]) begin
          older_r[pair_index(row, column)] <= 1'b0;
        end
      end
    end
  end

  // Oldest eligible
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

    assign o_oldest[row] = i_eligible[row] && ((i_eligible & arrived_before) == '0);
  end

`ifndef SYNTHESIS
  a_oldest_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_oldest & ~i_eligible) == '0);
`endif

endmodule

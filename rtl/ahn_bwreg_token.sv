// Whole-token flags of every partition's two buckets
//
// The regulator keeps two copies, one for its sort and one for the send on
// arrival. Each flag of the sort feeds every ID, and synthesis buffers such a
// net as a long chain, so the send takes its flags from a copy of its own.
module ahn_bwreg_token
  import ahn_pkg::*;
#(
    parameter int unsigned WHOLE_W = 10
) (
    input  logic [NUM_PART-1:0][WHOLE_W-1:0] i_min_whole,
    input  logic [NUM_PART-1:0][WHOLE_W-1:0] i_max_whole,
    input  logic [NUM_PART-1:0]              i_charge,
    output logic [NUM_PART-1:0]              o_min_token,
    output logic [NUM_PART-1:0]              o_max_token
);

  // The charge still on its way to the bucket counts as spent
  always_comb begin
    for (int p = 0; p < NUM_PART; p++) begin
      o_min_token[p] = $signed(i_min_whole[p]) >= $signed(WHOLE_W'(i_charge[p] ? 2 : 1));
      o_max_token[p] = $signed(i_max_whole[p]) >= $signed(WHOLE_W'(i_charge[p] ? 2 : 1));
    end
  end

endmodule

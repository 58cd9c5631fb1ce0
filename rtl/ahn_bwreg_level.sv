// First non-empty priority level of the bandwidth regulator
//
// The pick is a module of its own, which synthesis keeps, because a level
// below the first is almost never chosen under random simulation and ABC's
// choice computation stalls on the payer select that the level steers.
module ahn_bwreg_level
  import ahn_pkg::*;
#(
    parameter  int unsigned LEVELS  = 5,
    localparam int unsigned LEVEL_W = $clog2(LEVELS)
) (
    input  id_mask_t [ LEVELS-1:0] i_held,
    output id_mask_t               o_eligible,
    output logic     [LEVEL_W-1:0] o_level
);

  logic [LEVELS-1:0] filled;
  logic [LEVELS-1:0] first;

  always_comb begin
    for (int l = 0; l < LEVELS; l++) begin
      filled[l] = (i_held[l] != '0);
    end
    first = filled & ~(filled - 1'b1);

    o_level = '0;
    o_eligible = '0;
    for (int l = 0; l < LEVELS; l++) begin
      if (first[l]) begin
        o_level |= LEVEL_W'(l);
      end
      o_eligible |= {NUM_ID{first[l]}} & i_held[l];
    end
  end

`ifndef SYNTHESIS
  always_comb begin
    a_eligible_from_level : assert ((o_eligible & ~i_held[o_level]) == '0);
  end
`endif

endmodule

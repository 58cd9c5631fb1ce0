// Completion flags of the next collection state, and the lowest complete ID
module ahn_snoop_done
  import ahn_pkg::*;
(
    input  id_mask_t              i_active,
    input  rn_mask_t [NUM_ID-1:0] i_pending,
    input  rn_mask_t [NUM_ID-1:0] i_owing,
    output id_mask_t              o_complete,
    output id_mask_t              o_select
);

  always_comb begin
    for (int id = 0; id < NUM_ID; id++) begin
      o_complete[id] = i_active[id] && (i_pending[id] == '0) && (i_owing[id] == '0);
    end
  end

  assign o_select = o_complete & (~o_complete + 1'b1);

endmodule

// Tag and line compares for filter S3, each way against the lookup tag and
// each back-invalidation slot (or the victim leaving S4) against the line
module ahn_sf_s3_compare
  import ahn_pkg::*;
  import ahn_sf_pkg::*;
(
    input  line_t                     i_line,
    input  sf_tag_t    [ SF_WAYS-1:0] i_way_tag,
    input  binv_slot_t [NUM_BINV-1:0] i_binv_slots,
    input  logic                      i_s4_victim_valid,
    input  binv_t                     i_s4_victim_slot,
    input  line_t                     i_s4_victim_line,
    output logic       [ SF_WAYS-1:0] o_tag_match,
    output logic       [NUM_BINV-1:0] o_wait
);

  sf_tag_t tag;

  assign tag = line_tag(i_line);

  always_comb begin
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      o_tag_match[way] = (i_way_tag[way] == tag);
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < NUM_BINV; slot++) begin
      o_wait[slot] = (i_binv_slots[slot].valid && (i_binv_slots[slot].line == i_line))
          || (i_s4_victim_valid && (i_s4_victim_slot == BINV_W'(slot)) && (i_s4_victim_line == i_line));
    end
  end

endmodule

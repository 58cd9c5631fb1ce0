// Set matching for filter S3, which finds the newest write in flight to each
// way of the set and the ways the poison table holds for it
module ahn_sf_s3_match
  import ahn_pkg::*;
  import ahn_sf_pkg::*;
(
    input  sf_set_t                                            i_set,
    input  logic       [       SF_SOURCES-1:0]                 i_source_valid,
    input  sf_set_t    [       SF_SOURCES-1:0]                 i_source_set,
    input  sf_way_t    [       SF_SOURCES-1:0]                 i_source_way,
    input  sf_poison_t [SF_POISON_ENTRIES-1:0]                 i_poison,
    input  logic                                               i_s4_double_valid,
    input  sf_set_t                                            i_s4_set,
    input  sf_way_t                                            i_s4_double_way,
    output logic       [          SF_WAYS-1:0][SF_SOURCES-1:0] o_select,
    output logic       [          SF_WAYS-1:0]                 o_bypassed,
    output logic       [          SF_WAYS-1:0]                 o_poisoned
);

  logic [SF_SOURCES-1:0] source_match;
  logic [SF_WAYS-1:0][SF_SOURCES-1:0] way_match;

  // Sources on this set, by way
  always_comb begin
    for (int unsigned index = 0; index < SF_SOURCES; index++) begin
      source_match[index] = i_source_valid[index] && (i_source_set[index] == i_set);
    end
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      for (int unsigned index = 0; index < SF_SOURCES; index++) begin
        way_match[way][index] = source_match[index] && (i_source_way[index] == SF_WAY_W'(way));
      end
    end
  end

  // Newest source wins, lowest index first
  always_comb begin
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      o_select[way]   = way_match[way] & (~way_match[way] + 1'b1);
      o_bypassed[way] = |way_match[way];
    end
  end

  // Poisoned ways, including one S4 is adding now
  always_comb begin
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      o_poisoned[way] = i_s4_double_valid && (i_s4_set == i_set) && (i_s4_double_way == SF_WAY_W'(way));
      for (int unsigned index = 0; index < SF_POISON_ENTRIES; index++) begin
        o_poisoned[way] |= i_poison[index].valid && (i_poison[index].set == i_set)
            && (i_poison[index].way == SF_WAY_W'(way));
      end
    end
  end

endmodule

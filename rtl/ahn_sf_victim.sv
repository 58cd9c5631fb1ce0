// Way choice for an allocation: an invalid way first, else the fewest sharers
module ahn_sf_victim
  import ahn_pkg::*;
  import ahn_sf_pkg::*;
(
    input  logic      [SF_WAYS-1:0] i_eligible,
    input  logic      [SF_WAYS-1:0] i_valid,
    input  sf_count_t [SF_WAYS-1:0] i_count,
    input  sf_way_t                 i_pointer,
    output logic                    o_found,
    output logic      [SF_WAYS-1:0] o_select,
    output sf_way_t                 o_way
);

  localparam int unsigned KEY_W = SF_COUNT_W + 1;

  logic [SF_WAYS-1:0][  KEY_W-1:0] key;
  logic [SF_WAYS-1:0][SF_WAYS-1:0] beats;
  logic [SF_WAYS-1:0][SF_WAYS-1:0] rank_before;

  // An invalid way sorts below every valid one
  always_comb begin
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      key[way] = i_valid[way] ? {1'b1, i_count[way]} : '0;
    end
  end

  // Tie order starts at the pointer and wraps
  always_comb begin
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      for (int unsigned other = 0; other < SF_WAYS; other++) begin
        rank_before[way][other] = (SF_WAY_W'(way) - i_pointer) < (SF_WAY_W'(other) - i_pointer);
      end
    end
  end

  // All-pairs comparison, no chain of minimums
  always_comb begin
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      for (int unsigned other = 0; other < SF_WAYS; other++) begin
        if (way == other) begin
          beats[way][other] = 1'b1;
        end else begin
          beats[way][other] = !i_eligible[other] || (key[way] < key[other])
              || ((key[way] == key[other]) && rank_before[way][other]);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      o_select[way] = i_eligible[way] && (&beats[way]);
    end
  end

  assign o_found = |i_eligible;

  always_comb begin
    o_way = '0;
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      o_way = o_way | (o_select[way] ? SF_WAY_W'(way) : '0);
    end
  end

endmodule

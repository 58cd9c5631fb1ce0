// Poison table of the filter, which keeps ways with an uncorrectable error out
// of use until software asks for them to be cleared
module ahn_sf_poison
  import ahn_pkg::*;
  import ahn_sf_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_flush,
    input  logic                               i_insert,
    input  sf_set_t                            i_insert_set,
    input  sf_way_t                            i_insert_way,
    input  logic                               i_remove,
    input  logic       [      SF_POISON_W-1:0] i_remove_index,
    input  logic                               i_clear_request,
    input  logic       [      SF_POISON_W-1:0] i_clear_request_index,
    input  logic                               i_clear_take,
    output sf_poison_t [SF_POISON_ENTRIES-1:0] o_poison,
    output logic                               o_full,
    output logic                               o_overflow,
    output logic                               o_clear_valid,
    output logic       [      SF_POISON_W-1:0] o_clear_index,
    output sf_set_t                            o_clear_set,
    output sf_way_t                            o_clear_way
);

  sf_poison_t [SF_POISON_ENTRIES-1:0] poison_r;
  logic overflow_r;
  logic [SF_POISON_ENTRIES-1:0] clear_pending_r;
  logic [SF_POISON_W-1:0] free_index;

  // Lowest free entry
  always_comb begin
    o_full = 1'b1;
    free_index = '0;
    for (int signed index = SF_POISON_ENTRIES - 1; index >= 0; index--) begin
      if (!poison_r[index].valid) begin
        o_full = 1'b0;
        free_index = SF_POISON_W'(index);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      poison_r   <= '0;
      overflow_r <= 1'b0;
    end else begin
      if (i_remove) begin
        poison_r[i_remove_index].valid <= 1'b0;
      end
      if (i_insert) begin
        if (o_full) begin
          overflow_r <= 1'b1;
        end else begin
          poison_r[free_index].valid <= 1'b1;
          poison_r[free_index].set   <= i_insert_set;
          poison_r[free_index].way   <= i_insert_way;
        end
      end
    end
  end

  // Clear requests for entries that hold a way
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      clear_pending_r <= '0;
    end else begin
      if (i_clear_take) begin
        clear_pending_r[o_clear_index] <= 1'b0;
      end
      if (i_clear_request && poison_r[i_clear_request_index].valid) begin
        clear_pending_r[i_clear_request_index] <= 1'b1;
      end
    end
  end

  // Lowest pending clear
  always_comb begin
    o_clear_valid = 1'b0;
    o_clear_index = '0;
    for (int signed index = SF_POISON_ENTRIES - 1; index >= 0; index--) begin
      if (clear_pending_r[index]) begin
        o_clear_valid = 1'b1;
        o_clear_index = SF_POISON_W'(index);
      end
    end
  end

  assign o_clear_set = poison_r[o_clear_index].set;
  assign o_clear_way = poison_r[o_clear_index].way;
  assign o_poison = poison_r;
  assign o_overflow = overflow_r;

`ifndef SYNTHESIS
  a_take_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear_take |-> o_clear_valid);
`endif

endmodule

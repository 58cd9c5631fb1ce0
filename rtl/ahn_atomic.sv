// Far atomic unit
//
// We take one operation per cycle with the line beat that holds its target and
// the operand row of its ID. The first stage shifts target and operand down to
// lane 0, the second adds and compares, and the third picks the result, shifts
// it back to its byte lanes and merges it into the beat. The unit never stalls.
module ahn_atomic
  import ahn_pkg::*;
  import ahn_atomic_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Operation with its line beat and operand
    input logic        i_valid,
    input atomic_req_t i_req,
    input data_t       i_line,
    input logic        i_line_err,
    input data_t       i_operand,
    input logic        i_operand_err,

    // Result
    output logic           o_valid,
    output atomic_result_t o_result
);

  localparam int unsigned EXT_W = ATOMIC_ALU_W + 1;
  localparam int unsigned HALF_W = ATOMIC_ALU_W / 2;

  typedef logic [ATOMIC_ALU_W-1:0] alu_t;
  typedef logic [HALF_W-1:0] half_t;
  typedef logic signed [EXT_W-HALF_W-1:0] high_t;
  typedef logic [EXT_W-1:0] ext_t;
  typedef logic [ATOMIC_COMPARE_W-1:0] wide_t;

  // Byte enables of a target of 2^size bytes at lane 0
  function automatic be_t width_be(input size_t size);
    unique case (size)
      3'd0: width_be = be_t'(32'h0000_0001);
      3'd1: width_be = be_t'(32'h0000_0003);
      3'd2: width_be = be_t'(32'h0000_000f);
      3'd3: width_be = be_t'(32'h0000_00ff);
      default: width_be = be_t'(32'h0000_ffff);
    endcase
  endfunction

  function automatic wide_t width_mask(input be_t bytes);
    for (int byte_index = 0; byte_index < ATOMIC_COMPARE_W / 8; byte_index++) begin
      width_mask[byte_index*8+:8] = {8{bytes[byte_index]}};
    end
  endfunction

  // Sign or zero extension past the operand width, so that one signed compare
  // serves both the signed and the unsigned operations
  function automatic ext_t extend(input alu_t value, input logic [1:0] size, input logic signed_op);
    unique case (size)
      2'd0: extend = {{(EXT_W - 8) {signed_op & value[7]}}, value[7:0]};
      2'd1: extend = {{(EXT_W - 16) {signed_op & value[15]}}, value[15:0]};
      2'd2: extend = {{(EXT_W - 32) {signed_op & value[31]}}, value[31:0]};
      default: extend = {signed_op & value[63], value};
    endcase
  endfunction

  // ------------------------------------------------------------------
  // Input: shift target and operand to lane 0
  // ------------------------------------------------------------------

  size_t        in_target_size;
  be_t          in_width_be;
  be_t          in_target_be;
  beat_offset_t in_offset;
  beat_offset_t in_swap_offset;
  wide_t        in_line_low;
  wide_t        in_operand_low;
  wide_t        in_swap_low;
  wide_t        in_mask;
  logic         in_signed;

  // A compare target is the lower half of the operand
  assign in_target_size = (i_req.kind == ATOMIC_KIND_COMPARE) ? i_req.size - 3'd1 : i_req.size;
  assign in_width_be = width_be(in_target_size);
  assign in_offset = i_req.offset[ATOMIC_BEAT_OFFSET_W-1:0];
  assign in_target_be = in_width_be << in_offset;

  // The swap half follows the compare half, and the operand is aligned to its
  // whole size, so adding the half width never carries.
  assign in_swap_offset = in_offset | (beat_offset_t'(1) << in_target_size);

  assign in_line_low = wide_t'(i_line >> {in_offset, 3'b000});
  assign in_operand_low = wide_t'(i_operand >> {in_offset, 3'b000});
  assign in_swap_low = wide_t'(i_operand >> {in_swap_offset, 3'b000});
  assign in_mask = width_mask(in_width_be);
  assign in_signed = (i_req.op == ATOMIC_SMAX) || (i_req.op == ATOMIC_SMIN);

  // ------------------------------------------------------------------
  // Stage 1: add and compare
  // ------------------------------------------------------------------

  logic         s1_valid_r;
  id_t          s1_id_r;
  atomic_kind_e s1_kind_r;
  atomic_op_e   s1_op_r;
  beat_offset_t s1_offset_r;
  logic         s1_beat_r;
  be_t          s1_target_be_r;
  logic         s1_bad_r;
  data_t        s1_line_r;
  ext_t         s1_target_r;
  ext_t         s1_operand_r;
  wide_t        s1_compare_target_r;
  wide_t        s1_compare_r;
  wide_t        s1_swap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s1_id_r <= i_req.id;
      s1_kind_r <= i_req.kind;
      s1_op_r <= i_req.op;
      s1_offset_r <= in_offset;
      s1_beat_r <= i_req.offset[LINE_OFFSET_W-1];
      s1_target_be_r <= in_target_be;
      s1_bad_r <= i_line_err || i_operand_err;
      s1_line_r <= i_line;
      s1_target_r <= extend(in_line_low[ATOMIC_ALU_W-1:0], i_req.size[1:0], in_signed);
      s1_operand_r <= extend(in_operand_low[ATOMIC_ALU_W-1:0], i_req.size[1:0], in_signed);
      s1_compare_target_r <= in_line_low & in_mask;
      s1_compare_r <= in_operand_low & in_mask;
      s1_swap_r <= in_swap_low;
    end
  end

  alu_t             s1_sum;
  logic  [HALF_W:0] s1_sum_low;
  half_t            s1_sum_high;
  half_t            s1_sum_high_carry;
  high_t            s1_target_high;
  high_t            s1_operand_high;
  logic             s1_high_greater;
  logic             s1_high_equal;
  logic             s1_low_greater;
  logic             s1_greater;
  logic             s1_equal;

  // We split the add and the compare at bit 32 because the flow maps adders
  // as ripple carry and a 64-bit chain does not fit the cycle. The upper sum
  // is formed for both carries and the lower carry picks one.
  assign s1_sum_low = {1'b0, s1_target_r[HALF_W-1:0]} + {1'b0, s1_operand_r[HALF_W-1:0]};
  assign s1_sum_high = s1_target_r[ATOMIC_ALU_W-1:HALF_W] + s1_operand_r[ATOMIC_ALU_W-1:HALF_W];
  assign s1_sum_high_carry = s1_target_r[ATOMIC_ALU_W-1:HALF_W] +
      s1_operand_r[ATOMIC_ALU_W-1:HALF_W] + 1'b1;
  assign s1_sum = {s1_sum_low[HALF_W] ? s1_sum_high_carry : s1_sum_high, s1_sum_low[HALF_W-1:0]};

  assign s1_target_high = s1_target_r[EXT_W-1:HALF_W];
  assign s1_operand_high = s1_operand_r[EXT_W-1:HALF_W];
  assign s1_high_greater = (s1_target_high > s1_operand_high);
  assign s1_high_equal = (s1_target_high == s1_operand_high);
  assign s1_low_greater = (s1_target_r[HALF_W-1:0] > s1_operand_r[HALF_W-1:0]);
  assign s1_greater = s1_high_greater || (s1_high_equal && s1_low_greater);
  assign s1_equal = (s1_compare_target_r == s1_compare_r);

  // ------------------------------------------------------------------
  // Stage 2: result, realignment and merge
  // ------------------------------------------------------------------

  logic         s2_valid_r;
  id_t          s2_id_r;
  atomic_kind_e s2_kind_r;
  atomic_op_e   s2_op_r;
  beat_offset_t s2_offset_r;
  logic         s2_beat_r;
  be_t          s2_target_be_r;
  logic         s2_bad_r;
  data_t        s2_line_r;
  alu_t         s2_sum_r;
  logic         s2_greater_r;
  logic         s2_equal_r;
  alu_t         s2_target_r;
  alu_t         s2_operand_r;
  wide_t        s2_swap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_id_r <= s1_id_r;
      s2_kind_r <= s1_kind_r;
      s2_op_r <= s1_op_r;
      s2_offset_r <= s1_offset_r;
      s2_beat_r <= s1_beat_r;
      s2_target_be_r <= s1_target_be_r;
      s2_bad_r <= s1_bad_r;
      s2_line_r <= s1_line_r;
      s2_sum_r <= s1_sum;
      s2_greater_r <= s1_greater;
      s2_equal_r <= s1_equal;
      s2_target_r <= s1_target_r[ATOMIC_ALU_W-1:0];
      s2_operand_r <= s1_operand_r[ATOMIC_ALU_W-1:0];
      s2_swap_r <= s1_swap_r;
    end
  end

  alu_t  s2_alu;
  wide_t s2_value;
  logic  s2_apply;
  be_t   s2_write_be;
  data_t s2_new;
  data_t s2_data;
  data_t s2_old;

  // ALU result
  always_comb begin
    unique case (s2_op_r)
      ATOMIC_ADD: s2_alu = s2_sum_r;
      ATOMIC_CLR: s2_alu = s2_target_r & ~s2_operand_r;
      ATOMIC_EOR: s2_alu = s2_target_r ^ s2_operand_r;
      ATOMIC_SET: s2_alu = s2_target_r | s2_operand_r;
      ATOMIC_SMAX, ATOMIC_UMAX: s2_alu = s2_greater_r ? s2_target_r : s2_operand_r;
      default: s2_alu = s2_greater_r ? s2_operand_r : s2_target_r;
    endcase
  end

  // New value by kind
  always_comb begin
    unique case (s2_kind_r)
      ATOMIC_KIND_SWAP: s2_value = wide_t'(s2_operand_r);
      ATOMIC_KIND_COMPARE: s2_value = s2_swap_r;
      default: s2_value = wide_t'(s2_alu);
    endcase
  end

  // Nothing is written for a bad line or operand, or a failed compare
  assign s2_apply = !s2_bad_r && ((s2_kind_r != ATOMIC_KIND_COMPARE) || s2_equal_r);
  assign s2_write_be = s2_apply ? s2_target_be_r : '0;
  assign s2_new = data_t'(s2_value) << {s2_offset_r, 3'b000};

  // Merge into the beat
  always_comb begin
    for (int byte_index = 0; byte_index < BE_W; byte_index++) begin
      s2_data[byte_index*8+:8] = s2_write_be[byte_index] ?
          s2_new[byte_index*8+:8] : s2_line_r[byte_index*8+:8];
      s2_old[byte_index*8+:8] = (s2_target_be_r[byte_index] && !s2_bad_r) ?
          s2_line_r[byte_index*8+:8] : 8'h00;
    end
  end

  // ------------------------------------------------------------------
  // Output
  // ------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      o_result.id <= s2_id_r;
      o_result.beat <= s2_beat_r;
      o_result.data <= s2_data;
      o_result.write_be <= s2_write_be;
      o_result.old_data <= s2_old;
      o_result.target_be <= s2_target_be_r;
    end
  end

`ifndef SYNTHESIS
  logic old_outside_target;
  logic size_legal;
  logic offset_aligned;

  always_comb begin
    old_outside_target = 1'b0;
    for (int byte_index = 0; byte_index < BE_W; byte_index++) begin
      old_outside_target |= !o_result.target_be[byte_index] &&
          (o_result.old_data[byte_index*8+:8] != 8'h00);
    end
  end

  assign size_legal = (i_req.kind == ATOMIC_KIND_COMPARE) ?
      ((i_req.size >= 3'd1) && (i_req.size <= 3'd5)) : (i_req.size <= 3'd3);
  assign offset_aligned = ((i_req.offset & ((LINE_OFFSET_W'(1) << i_req.size) - 1'b1)) == '0);

  a_request_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> (i_req.id < id_t'(NUM_REQ_ID)));
  a_size_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> size_legal);
  a_offset_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> offset_aligned);
  a_valid_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##ATOMIC_LATENCY o_valid);
  a_valid_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $past(
      i_valid, ATOMIC_LATENCY
  ));
  a_id_pipeline :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> (o_result.id == $past(
      i_req.id, ATOMIC_LATENCY
  )));
  a_target_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> ($countones(
      o_result.target_be
  ) inside {1, 2, 4, 8, 16}));
  a_write_inside_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> ((o_result.write_be & ~o_result.target_be) == '0));
  a_write_all_or_none :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> (o_result.write_be == '0) || (o_result.write_be == o_result.target_be));
  a_old_inside_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !old_outside_target);
`endif

endmodule

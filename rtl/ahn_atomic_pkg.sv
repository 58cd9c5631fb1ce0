// Far atomic unit types
package ahn_atomic_pkg;

  import ahn_pkg::*;

  /* verilator lint_off UNUSEDPARAM */  // published for the tracker and the testbench

  // Cycles from an operation on the inputs to its result on the outputs
  localparam int unsigned ATOMIC_LATENCY = 3;

  // Operations between their line read and their buffer write, results
  // waiting for a bank write port included
  localparam int unsigned ATOMIC_HOLD_DEPTH = 4;
  localparam int unsigned ATOMIC_ISSUE_DEPTH = 2;

  // Widths. Every target lies in one beat because operands are at most 32
  // bytes and naturally aligned.
  localparam int unsigned ATOMIC_BEAT_OFFSET_W = 5;
  localparam int unsigned ATOMIC_ALU_W = 64;
  localparam int unsigned ATOMIC_COMPARE_W = 128;

  /* verilator lint_on UNUSEDPARAM */

  typedef logic [LINE_OFFSET_W-1:0] line_offset_t;
  typedef logic [ATOMIC_BEAT_OFFSET_W-1:0] beat_offset_t;
  typedef logic [NUM_REQ_ID-1:0] req_id_mask_t;

  typedef enum logic [1:0] {
    ATOMIC_KIND_STORE   = 2'd0,
    ATOMIC_KIND_LOAD    = 2'd1,
    ATOMIC_KIND_SWAP    = 2'd2,
    ATOMIC_KIND_COMPARE = 2'd3
  } atomic_kind_e;

  // tracker -> atomic (no ready): one operation, in the cycle its line beat
  // and operand arrive
  typedef struct packed {
    id_t          id;
    atomic_kind_e kind;
    atomic_op_e   op;
    size_t        size;
    line_offset_t offset;
  } atomic_req_t;

  // atomic -> databuf, tracker (no ready): the beat to write back and the
  // value for the response
  typedef struct packed {
    id_t   id;
    logic  beat;
    data_t data;
    be_t   write_be;
    data_t old_data;
    be_t   target_be;
  } atomic_result_t;

  // Decoded operation of an atomic ID, kept from its allocation
  typedef struct packed {
    atomic_kind_e kind;
    atomic_op_e   op;
    size_t        size;
    line_offset_t offset;
  } atomic_fields_t;

  // tracker -> atomic path (ready): run the ALU of an ID whose operand, snoop
  // responses and home read are all in
  typedef struct packed {
    id_t  id;
    logic line_err;
  } atomic_issue_t;

  // atomic path -> tracker (no ready): the result is in the buffer line and
  // the old value in its row. Error is set for a bad line or operand.
  typedef struct packed {
    id_t  id;
    logic error;
  } atomic_done_t;

  function automatic atomic_kind_e atomic_kind(input req_op_e opcode);
    if (opcode == REQ_ATOMIC_COMPARE) begin
      atomic_kind = ATOMIC_KIND_COMPARE;
    end else if (opcode == REQ_ATOMIC_SWAP) begin
      atomic_kind = ATOMIC_KIND_SWAP;
    end else if (atomic_store(opcode)) begin
      atomic_kind = ATOMIC_KIND_STORE;
    end else begin
      atomic_kind = ATOMIC_KIND_LOAD;
    end
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // the operation is the low three opcode bits
  function automatic atomic_op_e atomic_alu_op(input req_op_e opcode);
    atomic_alu_op = atomic_op_e'(opcode[2:0]);
  endfunction

  function automatic atomic_fields_t atomic_decode(input req_op_e opcode, input size_t size,
                                                   input pa_t addr);
    atomic_decode.kind = atomic_kind(opcode);
    atomic_decode.op = atomic_alu_op(opcode);
    atomic_decode.size = size;
    atomic_decode.offset = addr[LINE_OFFSET_W-1:0];
  endfunction

  // Byte enables of the target in its beat. A compare target is the lower
  // half of the operand.
  function automatic be_t atomic_target_be(input atomic_fields_t fields);
    size_t target_size;
    target_size = (fields.kind == ATOMIC_KIND_COMPARE) ? fields.size - 3'd1 : fields.size;
    atomic_target_be = ((be_t'(1) << (5'd1 << target_size[1:0])) - 1'b1) <<
        fields.offset[ATOMIC_BEAT_OFFSET_W-1:0];
    if (target_size[2]) begin
      atomic_target_be = be_t'(32'h0000_ffff) << fields.offset[ATOMIC_BEAT_OFFSET_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage

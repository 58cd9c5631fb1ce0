// Far atomic unit types
package ahn_atomic_pkg;

  import ahn_pkg::*;

  /* verilator lint_off UNUSEDPARAM */  // published for the tracker and the testbench

  // Cycles from an operation on the inputs to its result on the outputs
  localparam int unsigned ATOMIC_LATENCY = 3;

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
  /* verilator lint_on UNUSEDSIGNAL */

endpackage

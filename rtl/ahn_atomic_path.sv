// Atomic path beside the data buffer
//
// We keep the decoded operation of every atomic ID from its allocation, take
// operations from the tracker into a short queue, and read the beat of the
// buffer line that holds the target together with the operand row. The ALU
// result waits in a small queue for a bank write port that RXDAT does not
// use, and the old target value goes to a row of its own for the CompData.
module ahn_atomic_path
  import ahn_pkg::*;
  import ahn_atomic_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic   i_alloc_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // only the ID and the atomic fields are kept
    input alloc_t i_alloc,
    /* verilator lint_on UNUSEDSIGNAL */

    // RXDAT head, taken every cycle
    input logic         i_rxdat_valid,
    input dat_flit_t    i_rxdat,
    input req_id_mask_t i_expect_operand,

    // Operations from the tracker
    input  logic          i_issue_valid,
    input  atomic_issue_t i_issue,
    output logic          o_issue_ready,

    // Line beat read, answered the cycle after the grant
    output logic  o_read_valid,
    output id_t   o_read_id,
    output logic  o_read_beat,
    input  logic  i_read_grant,
    input  data_t i_read_data,

    // Result write
    output logic  o_write_valid,
    output id_t   o_write_id,
    output logic  o_write_beat,
    output data_t o_write_data,
    input  logic  i_write_grant,

    output logic         o_done_valid,
    output atomic_done_t o_done,

    // CompData of an atomic: target beat and byte enables of the send's ID,
    // and its old value row one cycle after the read
    input  id_t   i_send_id,
    output logic  o_send_beat,
    output be_t   o_send_be,
    input  logic  i_old_read,
    output data_t o_old_data
);

  localparam int unsigned RAM_DEPTH = 128;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned HOLD_COUNT_W = $clog2(ATOMIC_HOLD_DEPTH + 1);

  typedef struct packed {
    id_t   id;
    logic  beat;
    data_t data;
    logic  error;
  } hold_entry_t;

  // Decoded operations
  atomic_fields_t fields_r[NUM_REQ_ID];

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid && (i_alloc.id < id_t'(NUM_REQ_ID)) &&
        (req_kind(i_alloc.opcode) == KIND_ATOMIC)) begin
      fields_r[i_alloc.id] <= atomic_decode(i_alloc.opcode, i_alloc.size, i_alloc.addr);
    end
  end

  assign o_send_beat = fields_r[i_send_id].offset[LINE_OFFSET_W-1];
  assign o_send_be = atomic_target_be(fields_r[i_send_id]);

  // ------------------------------------------------------------------
  // Issue queue and line read
  // ------------------------------------------------------------------

  atomic_issue_t issue_head;
  logic          issue_empty;
  logic          issue_full;
  logic [$clog2(ATOMIC_ISSUE_DEPTH+1)-1:0] issue_count;
  logic          issue_pop;
  logic [HOLD_COUNT_W-1:0] in_flight_r;
  logic          write_fire;

  ahn_fifo #(
      .WIDTH($bits(atomic_issue_t)),
      .DEPTH(ATOMIC_ISSUE_DEPTH)
  ) u_issue_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_issue_valid && o_issue_ready),
      .i_data (i_issue),
      .i_pop  (issue_pop),
      .o_data (issue_head),
      .o_empty(issue_empty),
      .o_full (issue_full),
      .o_count(issue_count)
  );

  assign o_issue_ready = !issue_full;

  // An operation starts only while the hold queue has room for its result,
  // so a result never finds the queue full.
  assign o_read_valid = !issue_empty && (in_flight_r < HOLD_COUNT_W'(ATOMIC_HOLD_DEPTH));
  assign o_read_id = issue_head.id;
  assign o_read_beat = fields_r[issue_head.id].offset[LINE_OFFSET_W-1];
  assign issue_pop = o_read_valid && i_read_grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r <= '0;
    end else begin
      in_flight_r <= in_flight_r + HOLD_COUNT_W'(issue_pop) - HOLD_COUNT_W'(write_fire);
    end
  end

  // Operation meets its line beat and operand row
  logic        op_valid_r;
  atomic_req_t op_r;
  logic        op_line_err_r;
  data_t       operand;
  logic        operand_err;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_valid_r <= 1'b0;
    end else begin
      op_valid_r <= issue_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_pop) begin
      op_r.id <= issue_head.id;
      op_r.kind <= fields_r[issue_head.id].kind;
      op_r.op <= fields_r[issue_head.id].op;
      op_r.size <= fields_r[issue_head.id].size;
      op_r.offset <= fields_r[issue_head.id].offset;
      op_line_err_r <= issue_head.line_err;
    end
  end

  ahn_operand_store u_operand_store (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_alloc_valid   (i_alloc_valid),
      .i_alloc_id      (i_alloc.id),
      .i_alloc_beat    (i_alloc.addr[LINE_OFFSET_W-1]),
      .i_rxdat_valid   (i_rxdat_valid),
      .i_rxdat         (i_rxdat),
      .i_expect_operand(i_expect_operand),
      .i_read_valid    (issue_pop),
      .i_read_id       (issue_head.id),
      .o_read_data     (operand),
      .o_read_err      (operand_err)
  );

  // ------------------------------------------------------------------
  // ALU
  // ------------------------------------------------------------------

  logic                           alu_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // The new beat is written whole, and the send takes the target bytes from
  // the decoded fields, so the two masks are not needed here.
  atomic_result_t                 alu_result;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ATOMIC_LATENCY-1:0]      error_pipe_r;

  ahn_atomic u_atomic (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (op_valid_r),
      .i_req        (op_r),
      .i_line       (i_read_data),
      .i_line_err   (op_line_err_r),
      .i_operand    (operand),
      .i_operand_err(operand_err),
      .o_valid      (alu_valid),
      .o_result     (alu_result)
  );

  // The error flag rides beside the unit's fixed latency
  always_ff @(posedge i_clk) begin
    error_pipe_r <= {error_pipe_r[ATOMIC_LATENCY-2:0], op_line_err_r || operand_err};
  end

  // Old value row for the CompData
  ahn_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(RAM_DEPTH),
      .MACRO(1'b1)
  ) u_old_ram (
      .i_clk  (i_clk),
      .i_re   (i_old_read),
      .i_raddr(RAM_ADDR_W'(i_send_id)),
      .o_rdata(o_old_data),
      .i_we   (alu_valid),
      .i_waddr(RAM_ADDR_W'(alu_result.id)),
      .i_wdata(alu_result.old_data)
  );

  // ------------------------------------------------------------------
  // Result write
  // ------------------------------------------------------------------

  // A result goes straight to its bank when nothing waits before it and RXDAT
  // leaves the write port free, and otherwise waits in the hold queue.
  hold_entry_t result;
  hold_entry_t hold_head;
  hold_entry_t write_entry;
  logic        hold_empty;
  logic        hold_full;
  logic        hold_push;
  logic        hold_pop;
  logic [HOLD_COUNT_W-1:0] hold_count;

  assign result.id = alu_result.id;
  assign result.beat = alu_result.beat;
  assign result.data = alu_result.data;
  assign result.error = error_pipe_r[ATOMIC_LATENCY-1];

  assign write_entry = hold_empty ? result : hold_head;
  assign o_write_valid = !hold_empty || alu_valid;
  assign o_write_id = write_entry.id;
  assign o_write_beat = write_entry.beat;
  assign o_write_data = write_entry.data;
  assign write_fire = o_write_valid && i_write_grant;
  assign hold_pop = write_fire && !hold_empty;
  assign hold_push = alu_valid && (!hold_empty || !i_write_grant);

  ahn_fifo #(
      .WIDTH($bits(hold_entry_t)),
      .DEPTH(ATOMIC_HOLD_DEPTH)
  ) u_hold_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (hold_push),
      .i_data (result),
      .i_pop  (hold_pop),
      .o_data (hold_head),
      .o_empty(hold_empty),
      .o_full (hold_full),
      .o_count(hold_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done_valid <= 1'b0;
    end else begin
      o_done_valid <= write_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_fire) begin
      o_done.id <= write_entry.id;
      o_done.error <= write_entry.error;
    end
  end

`ifndef SYNTHESIS
  a_issue_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_issue_valid |-> (i_issue.id < id_t'(NUM_REQ_ID)));
  a_issue_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_issue_valid && !o_issue_ready |=> i_issue_valid && $stable(
      i_issue
  ));
  a_hold_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_push |-> !hold_full);
  a_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(in_flight_r) <= ATOMIC_HOLD_DEPTH) && (hold_count <= in_flight_r));
  a_issue_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(issue_count) <= ATOMIC_ISSUE_DEPTH);
  a_old_read_atomic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_old_read |-> (i_send_id < id_t'(NUM_REQ_ID)));
`endif

endmodule

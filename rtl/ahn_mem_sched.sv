// Memory request scheduling shared by both memory ports. Requests from the
// tracker and from back-invalidation are taken in turn, wait in the memory
// request queue, and leave one per cycle in the order the bandwidth regulator
// allows while fewer than mem_slots requests are outstanding. A request that
// finds nothing waiting and passes the token test leaves in the cycle it
// arrives.
module ahn_mem_sched
  import ahn_pkg::*;
#(
    localparam int unsigned SLOT_W = ID_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // Requests
    input  logic     i_trk_req_valid,
    input  mem_req_t i_trk_req,
    output logic     o_trk_req_ready,
    input  logic     i_binv_req_valid,
    input  mem_req_t i_binv_req,
    output logic     o_binv_req_ready,
    output logic     o_push_valid,
    output mem_req_t o_push,

    // Heads that back-invalidation waits on
    input logic          i_found_valid,
    input hazard_found_t i_found,
    input logic          i_retire_valid,
    input retire_t       i_retire,

    // Partitions waiting behind each request ID
    input logic [NUM_REQ_ID-1:0][NUM_PART-1:0] i_waiter_part,
    input logic [NUM_REQ_ID-1:0][NUM_PART-1:0] i_waiter_top,

    // Issue to the port
    output logic     o_issue_valid,
    output id_t      o_issue_id,
    output mem_req_t o_issue,
    output part_t    o_issue_charge_part,
    input  logic     i_issue_ready,

    // Slots freed by the port this cycle
    input logic [1:0] i_slots_freed,

    output id_mask_t              o_pending,
    output logic     [SLOT_W-1:0] o_slots_used,
    input  id_t                   i_line_id,
    output line_t                 o_line,
    input  id_t                   i_request_id,
    output mem_req_t              o_request,

    // Partitions in debt
    output logic [NUM_PART-1:0] o_debt
);

  typedef enum logic {
    SRC_TRACKER = 1'b0,
    SRC_BINV    = 1'b1
  } req_source_e;

  // Intake, alternating when both ask
  req_source_e source_pointer_r;
  req_source_e source;
  logic        push;
  mem_req_t    push_req;

  always_comb begin
    if (i_trk_req_valid && i_binv_req_valid) begin
      source = source_pointer_r;
    end else if (i_binv_req_valid) begin
      source = SRC_BINV;
    end else begin
      source = SRC_TRACKER;
    end
  end

  assign o_trk_req_ready = i_trk_req_valid && (source == SRC_TRACKER);
  assign o_binv_req_ready = i_binv_req_valid && (source == SRC_BINV);
  assign push = o_trk_req_ready || o_binv_req_ready;
  assign push_req = (source == SRC_BINV) ? i_binv_req : i_trk_req;
  assign o_push_valid = push;
  assign o_push = push_req;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      source_pointer_r <= SRC_TRACKER;
    end else if (push) begin
      source_pointer_r <= (source == SRC_TRACKER) ? SRC_BINV : SRC_TRACKER;
    end
  end

  // Queue and regulator
  id_mask_t                pending;
  logic                    empty;
  id_mask_t                eligible;
  logic                    pick_valid;
  id_t                     pick_id;
  id_mask_t                pick_onehot;
  mem_req_t                pick;
  logic     [NUM_PART-1:0] part_token;
  id_mask_t                binv_head;
  logic                    trk_allowed;
  logic                    binv_allowed;
  logic                    push_allowed;
  logic                    direct_trk;
  logic                    direct_binv;
  logic                    direct_ok;
  logic                    direct;
  logic                    queue_pop;
  logic     [  SLOT_W-1:0] slots_used_r;
  logic                    slot_free;
  part_t                   pick_charge_part;
  logic                    pick_spent;
  logic                    pick_ok;

  ahn_mem_queue u_queue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push_valid (push),
      .i_push       (push_req),
      .i_push_direct(direct),
      .i_eligible   (eligible),
      .o_pending    (pending),
      .o_empty      (empty),
      .o_pick_valid (pick_valid),
      .o_pick_id    (pick_id),
      .o_pick_onehot(pick_onehot),
      .o_pick       (pick),
      .i_pop        (queue_pop),
      .i_line_id    (i_line_id),
      .o_line       (o_line),
      .i_request_id (i_request_id),
      .o_request    (o_request)
  );

  ahn_bwreg u_bwreg (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_push_valid      (push),
      .i_push            (push_req),
      .i_found_valid     (i_found_valid),
      .i_found           (i_found),
      .i_retire_valid    (i_retire_valid),
      .i_retire          (i_retire),
      .i_pending         (pending),
      .o_eligible        (eligible),
      .o_part_token      (part_token),
      .o_binv_head       (binv_head),
      .i_issue           (o_issue_valid && i_issue_ready),
      .i_issue_direct    (direct_ok),
      .i_pick            (pick_onehot),
      .o_pick_charge_part(pick_charge_part),
      .o_pick_spent      (pick_spent),
      .i_waiter_part     (i_waiter_part),
      .i_waiter_top      (i_waiter_top),
      .o_debt            (o_debt)
  );

  assign slot_free = (slots_used_r < SLOT_W'(i_cfg.mem_slots));

  // Direct issue
  // A request taken while nothing waits in the queue is the oldest, so we send
  // it without the round trip through the queue. The token test runs on both
  // inputs beside the intake choice, which then only selects.
  assign trk_allowed = i_trk_req.bypass_tokens || binv_head[i_trk_req.id] ||
                       part_token[i_trk_req.part_id];
  assign binv_allowed = i_binv_req.bypass_tokens || binv_head[i_binv_req.id] ||
                        part_token[i_binv_req.part_id];
  assign push_allowed = (source == SRC_BINV) ? binv_allowed : trk_allowed;
  assign direct_trk = o_trk_req_ready && trk_allowed && empty && slot_free;
  assign direct_binv = o_binv_req_ready && binv_allowed && empty && slot_free;
  assign direct_ok = direct_trk || direct_binv;
  assign direct = direct_ok && i_issue_ready;
  assign pick_ok = pick_valid && slot_free && !pick_spent;
  assign queue_pop = pick_ok && i_issue_ready;

  assign o_issue_valid = direct_ok || pick_ok;

  always_comb begin
    if (direct_trk) begin
      o_issue_id = i_trk_req.id;
      o_issue = i_trk_req;
      o_issue_charge_part = i_trk_req.part_id;
    end else if (direct_binv) begin
      o_issue_id = i_binv_req.id;
      o_issue = i_binv_req;
      o_issue_charge_part = i_binv_req.part_id;
    end else begin
      o_issue_id = pick_id;
      o_issue = pick;
      o_issue_charge_part = pick_charge_part;
    end
  end
  assign o_pending = pending;
  assign o_slots_used = slots_used_r;

  // Memory slots
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slots_used_r <= '0;
    end else begin
      slots_used_r <= slots_used_r + SLOT_W'(o_issue_valid && i_issue_ready) - SLOT_W'(i_slots_freed);
    end
  end

`ifndef SYNTHESIS
  a_trk_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_trk_req_valid && !o_trk_req_ready |=> i_trk_req_valid && $stable(
      i_trk_req
  ));
  a_binv_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_binv_req_valid && !o_binv_req_ready |=> i_binv_req_valid && $stable(
      i_binv_req
  ));
  a_one_req_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_trk_req_ready && o_binv_req_ready));
  a_slots_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(slots_used_r) <= NUM_ID);
  a_slots_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(i_slots_freed) <= 32'(slots_used_r) + 32'(o_issue_valid && i_issue_ready));
  a_issue_under_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_issue_valid |-> slots_used_r < SLOT_W'(i_cfg.mem_slots));
  a_direct_passes_tokens :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) direct |-> push_allowed);
  a_direct_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) direct_ok |-> pending == '0);
`endif

endmodule

// First step of a flow. A lookup result selects its entry's request, and the
// rules of the request's class turn the filter view and the exclusive monitor
// into the entry's first work, the view it keeps and its first message fields.
// The monitor is read and changed here, because the lookup result is where
// requests to one line are serialized.
module ahn_trk_lookup
  import ahn_pkg::*;
  import ahn_trk_pkg::*;
#(
    parameter  int unsigned ENTRIES = TRK_ENTRIES,
    parameter  int unsigned GROUP   = TRK_GROUP,
    localparam int unsigned GROUPS  = (ENTRIES + GROUP - 1) / GROUP
) (
    input logic i_clk,
    input logic i_rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    // A dropped update needs no action, so the flag is not read.
    input logic    i_rsp_valid,
    input sf_rsp_t i_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    input trk_req_t [ENTRIES-1:0] i_req,

    output logic      [ENTRIES-1:0] o_start,
    output logic      [ENTRIES-1:0] o_update_done,
    output logic      [ENTRIES-1:0] o_update_retry,
    output trk_view_t [ GROUPS-1:0] o_view,
    output trk_step_t [ GROUPS-1:0] o_step,
    output logic                    o_excl_pass,
    output logic                    o_excl_fail,

    // The result's request and first memory request, for the issue bypass
    output logic     o_first_mem,
    output id_t      o_first_id,
    output trk_req_t o_first_req,
    output mem_op_e  o_first_op,
    output resp_e    o_first_resp
);

  logic      lookup_valid;
  trk_req_t  req;
  trk_view_t result_view;
  logic      stash;
  logic      held;
  logic      monitor_pass;
  trk_step_t step_of      [2];
  trk_view_t view_of      [2];
  trk_step_t step;
  trk_view_t view;

  // Entry of the result
  assign lookup_valid = i_rsp_valid && (i_rsp.op == SF_OP_LOOKUP);

  always_comb begin
    for (int n = 0; n < ENTRIES; n++) begin
      o_start[n] = lookup_valid && (i_rsp.id == id_t'(n));
      o_update_done[n] = i_rsp_valid && (i_rsp.op == SF_OP_UPDATE) && (i_rsp.id == id_t'(n)) && !i_rsp.retry;
      o_update_retry[n] = i_rsp_valid && (i_rsp.op == SF_OP_UPDATE) && (i_rsp.id == id_t'(n)) && i_rsp.retry;
    end
  end

  always_comb begin
    req = '0;
    for (int n = 0; n < ENTRIES; n++) begin
      if (o_start[n]) begin
        req = req | i_req[n];
      end
    end
  end

  // Monitor
  assign result_view = lookup_view(i_rsp);
  assign held = result_view.broadcast || result_view.presence[req.rn];

  ahn_trk_monitor u_monitor (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (o_start != '0),
      .i_rn    (req.rn),
      .i_line  (req.line),
      .i_opcode(req.opcode),
      .i_excl  (req.excl),
      .i_held  (held),
      .o_pass  (monitor_pass)
  );

  // First step for either monitor answer. The monitor compares the line after
  // the entry select, so we work out both steps beside it and let its answer
  // pick one at the end, which keeps it off the rest of the rules.
  assign stash = (req_kind(req.opcode) == KIND_STASH);

  for (genvar pass = 0; pass < 2; pass++) begin : g_outcome
    assign step_of[pass] = stash ? flow_start_stash(
        req, result_view, 1'(pass)
    ) : flow_start(
        req, result_view, 1'(pass)
    );
    assign view_of[pass] = stash ? flow_start_view_stash(
        req, result_view, step_of[pass]
    ) : flow_start_view(
        req, result_view, step_of[pass]
    );
  end

  assign step = monitor_pass ? step_of[1] : step_of[0];
  assign view = monitor_pass ? view_of[1] : view_of[0];

  // One copy of the first step per group of entries, cleared unless the
  // result is for that group, so that each copy gets a driver of its own
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      if (o_start[g*GROUP+:GROUP] != '0) begin
        o_step[g] = step;
        o_view[g] = view;
      end else begin
        o_step[g] = '0;
        o_view[g] = '0;
      end
    end
  end

  assign o_first_mem  = lookup_valid && step.todo.mem;
  assign o_first_id   = i_rsp.id;
  assign o_first_req  = req;
  assign o_first_op   = step.action.mem_op;
  assign o_first_resp = step.action.mem_resp;

  // Exclusive store outcome, for the event counters
  assign o_excl_pass  = (o_start != '0) && (step.action.grant_err == RESPERR_EXOK);
  assign o_excl_fail  = (o_start != '0) && step.action.excl_fail;

`ifndef SYNTHESIS
  a_start_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_start));

  // Every write of the filter keeps an O or U owner among the holders, so
  // a lookup that hits such an entry finds the owner's presence bit set.
  a_lookup_owner_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (lookup_valid && i_rsp.hit && ((i_rsp.state == SF_O) || (i_rsp.state == SF_U))) |->
      i_rsp.presence[i_rsp.owner]);
`endif

endmodule

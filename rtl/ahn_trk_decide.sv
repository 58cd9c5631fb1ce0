// Next-step rules shared by one group of tracker entries. An entry raises a
// request once it has new results and nothing outstanding, and we pick one
// request per cycle round robin. The pick is registered, and in the next cycle
// the rules run on that entry's state and the step goes back to it.
module ahn_trk_decide
  import ahn_pkg::*;
  import ahn_trk_pkg::*;
#(
    parameter  int unsigned SIZE    = 11,
    localparam int unsigned INDEX_W = (SIZE > 1) ? $clog2(SIZE) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic        [SIZE-1:0] i_request,
    input trk_req_t    [SIZE-1:0] i_req,
    input trk_view_t   [SIZE-1:0] i_view,
    input trk_result_t [SIZE-1:0] i_result,
    input trk_action_t [SIZE-1:0] i_action,

    output logic      [SIZE-1:0] o_decide,
    output trk_step_t            o_step
);

  logic [SIZE-1:0] request;
  logic [SIZE-1:0] upper;
  logic [SIZE-1:0] from;
  logic [SIZE-1:0] pick;
  logic [INDEX_W-1:0] pick_index;
  logic [SIZE-1:0] picked_r;
  logic [INDEX_W-1:0] ptr_r;

  trk_req_t req;
  trk_view_t view;
  trk_result_t result;
  trk_action_t action;

  // Pick. The entry picked last cycle still requests until its step is written.
  assign request = i_request & ~picked_r;
  assign upper = request & ~((SIZE'(1) << ptr_r) - 1'b1);
  assign from = (upper != '0) ? upper : request;
  assign pick = from & (~from + 1'b1);

  always_comb begin
    pick_index = '0;
    for (int i = 0; i < SIZE; i++) begin
      if (pick[i]) begin
        pick_index = pick_index | INDEX_W'(i);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      picked_r <= '0;
      ptr_r <= '0;
    end else begin
      picked_r <= pick;
      if (pick != '0) begin
        ptr_r <= (pick_index == INDEX_W'(SIZE - 1)) ? '0 : pick_index + 1'b1;
      end
    end
  end

  // Picked entry state
  always_comb begin
    req = '0;
    view = '0;
    result = '0;
    action = '0;
    for (int i = 0; i < SIZE; i++) begin
      if (picked_r[i]) begin
        req = req | i_req[i];
        view = view | i_view[i];
        result = result | i_result[i];
        action = action | i_action[i];
      end
    end
  end

  // Rules
  assign o_step = (req_kind(req.opcode) == KIND_STASH) ?
      flow_next_stash(req, view, result, action) : flow_next(req, view, result, action);
  assign o_decide = picked_r;

`ifndef SYNTHESIS
  a_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(picked_r));
  a_picked_requests :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (picked_r & ~i_request) == '0);
`endif

endmodule

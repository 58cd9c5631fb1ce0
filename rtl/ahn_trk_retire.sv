// Retire. An idle entry is picked by its own scheduler and its ID goes back
// to admission with the partition and class it was charged to. A CompAck that
// is the last thing owed retires its entry in the cycle it arrives, which
// keeps the ID turnaround inside its budget, and the scheduled pick yields to
// it and is taken in a later cycle.
module ahn_trk_retire
  import ahn_pkg::*;
  import ahn_trk_pkg::*;
#(
    parameter int unsigned ENTRIES = TRK_ENTRIES
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic     [ENTRIES-1:0] i_idle,
    input logic     [ENTRIES-1:0] i_ack_last,
    input logic     [ENTRIES-1:0] i_ack,
    input id_t                    i_ack_id,
    input trk_req_t [ENTRIES-1:0] i_req,

    output logic    [ENTRIES-1:0] o_grant,
    output logic                  o_retire_valid,
    output retire_t               o_retire
);

  logic [ENTRIES-1:0] ack_retire_hit;
  logic ack_retire;
  logic sched_valid;
  logic [ENTRIES-1:0] sched_grant;
  id_t sched_index;
  trk_req_t req;

  assign ack_retire_hit = i_ack & i_ack_last;
  assign ack_retire = (ack_retire_hit != '0);

  ahn_trk_sched #(
      .WIDTH(ENTRIES),
      .GROUP(TRK_GROUP)
  ) u_sched (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(i_idle),
      .i_accept (sched_valid && !ack_retire),
      .o_valid  (sched_valid),
      .o_grant  (sched_grant),
      .o_index  (sched_index)
  );

  assign o_retire_valid = ack_retire || sched_valid;
  assign o_grant = ack_retire ? ack_retire_hit : sched_grant;

  // Retired entry
  always_comb begin
    req = '0;
    for (int n = 0; n < ENTRIES; n++) begin
      if (o_grant[n]) begin
        req = req | i_req[n];
      end
    end
  end

  assign o_retire.id = ack_retire ? i_ack_id : sched_index;
  assign o_retire.part_id = req.part_id;
  assign o_retire.req_class = qos_class(req.qos);

`ifndef SYNTHESIS
  a_retire_nothing_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_retire_valid |-> ((o_grant & ~i_idle & ~ack_retire_hit) == '0));
  a_retire_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_retire_valid |-> (o_grant == (ENTRIES'(1) << o_retire.id)));
  a_one_retire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
`endif

endmodule

// Retire. An idle entry is picked by its own scheduler into a held register,
// and its ID goes back to admission from there, with the partition and class
// it was charged to, in the next cycle. A CompAck that is the last thing owed
// retires its entry in the cycle after it reaches the RXRSP port, which keeps
// the ID turnaround inside its budget, and the held pick yields to it. The
// retire output is formed from flops only.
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
    input logic     [ENTRIES-1:0] i_ack_match,
    input id_t                    i_ack_id,
    input part_t                  i_ack_part,
    input class_t                 i_ack_class,
    input trk_req_t [ENTRIES-1:0] i_req,

    output logic    [ENTRIES-1:0] o_grant,
    output logic                  o_retire_valid,
    output retire_t               o_retire
);

  logic [ENTRIES-1:0] ack_retire_hit;
  logic ack_retire;
  logic [ENTRIES-1:0] entry_retire_hit;
  logic entry_retire;
  logic sched_valid;
  logic [ENTRIES-1:0] sched_grant;
  id_t sched_index;
  trk_req_t sched_req;
  logic held_taken;
  logic held_load;

  logic held_valid_r;
  logic [ENTRIES-1:0] held_grant_r;
  retire_t held_r;

  // CompAck retire
  // We form it twice. The copy from the raw match drives only the retire
  // output, so that its select carries few loads, and the copy from the
  // accepted CompAck drives the entries and the held register. They are
  // equal, because an entry that owes only its CompAck is active and owes no
  // lookup.
  assign ack_retire_hit = i_ack_match & i_ack_last;
  assign ack_retire = (ack_retire_hit != '0);
  assign entry_retire_hit = i_ack & i_ack_last;
  assign entry_retire = (entry_retire_hit != '0);

  // Scheduled pick, a cycle ahead
  ahn_trk_sched #(
      .WIDTH(ENTRIES),
      .GROUP(TRK_GROUP)
  ) u_sched (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(i_idle & ~held_grant_r),
      .i_accept (sched_valid && held_load),
      .o_valid  (sched_valid),
      .o_grant  (sched_grant),
      .o_index  (sched_index)
  );

  always_comb begin
    sched_req = '0;
    for (int n = 0; n < ENTRIES; n++) begin
      if (sched_grant[n]) begin
        sched_req = sched_req | i_req[n];
      end
    end
  end

  assign held_taken = held_valid_r && !entry_retire;
  assign held_load  = !held_valid_r || held_taken;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_valid_r <= 1'b0;
      held_grant_r <= '0;
      held_r       <= '0;
    end else if (held_load) begin
      held_valid_r     <= sched_valid;
      held_grant_r     <= sched_grant;
      held_r.id        <= sched_index;
      held_r.part_id   <= sched_req.part_id;
      held_r.req_class <= qos_class(sched_req.qos);
    end
  end

  // Retire output
  assign o_retire_valid = ack_retire || held_valid_r;
  assign o_grant = entry_retire ? entry_retire_hit : held_grant_r;

  always_comb begin
    if (ack_retire) begin
      o_retire.id = i_ack_id;
      o_retire.part_id = i_ack_part;
      o_retire.req_class = i_ack_class;
    end else begin
      o_retire = held_r;
    end
  end

`ifndef SYNTHESIS
  a_retire_nothing_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_retire_valid |-> ((o_grant & ~i_idle & ~ack_retire_hit) == '0));
  a_retire_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_retire_valid |-> (o_grant == (ENTRIES'(1) << o_retire.id)));
  a_retire_charge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_retire_valid |-> ((o_retire.part_id == i_req[o_retire.id].part_id) &&
                          (o_retire.req_class == qos_class(
      i_req[o_retire.id].qos
  ))));
  a_one_retire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
  a_held_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_valid_r |-> (held_grant_r != '0) && ((held_grant_r & ~i_idle) == '0));
  a_held_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !held_valid_r |-> (held_grant_r == '0));
  a_ack_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entry_retire_hit == ack_retire_hit);
  a_ack_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ack_retire_hit & held_grant_r) == '0);
`endif

endmodule

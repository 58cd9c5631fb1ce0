// Tracker side of the atomics: picks one entry per cycle whose ALU step is
// due, sends it to the atomic path, and turns the path's done reports into
// per-entry events.
module ahn_trk_atomic
  import ahn_pkg::*;
  import ahn_trk_pkg::*;
  import ahn_atomic_pkg::*;
#(
    parameter int unsigned ENTRIES = TRK_ENTRIES
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic [ENTRIES-1:0] i_request,
    input  logic [ENTRIES-1:0] i_line_bad,
    output logic [ENTRIES-1:0] o_taken,

    output logic          o_issue_valid,
    output atomic_issue_t o_issue,
    input  logic          i_issue_ready,

    input  logic               i_done_valid,
    input  atomic_done_t       i_done,
    output logic [ENTRIES-1:0] o_done,
    output logic               o_stat_done
);

  logic [ENTRIES-1:0] grant;
  id_t                index;
  logic               accept;

  ahn_trk_sched #(
      .WIDTH(ENTRIES),
      .GROUP(TRK_GROUP)
  ) u_sched (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(i_request),
      .i_accept (accept),
      .o_valid  (o_issue_valid),
      .o_grant  (grant),
      .o_index  (index)
  );

  assign accept = o_issue_valid && i_issue_ready;
  assign o_taken = accept ? grant : '0;
  assign o_issue.id = index;
  assign o_issue.line_err = |(grant & i_line_bad);

  always_comb begin
    for (int n = 0; n < ENTRIES; n++) begin
      o_done[n] = i_done_valid && (i_done.id == id_t'(n));
    end
  end

  // Failed compares count, bad lines and operands do not
  assign o_stat_done = i_done_valid && !i_done.error;

`ifndef SYNTHESIS
  a_issue_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_issue_valid && !i_issue_ready |=> o_issue_valid && $stable(
      o_issue
  ));
  a_done_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_done_valid |-> (i_done.id < id_t'(ENTRIES)));
`endif

endmodule

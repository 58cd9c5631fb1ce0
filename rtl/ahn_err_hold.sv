// Error events of one unit, one per cycle to the register file. Each kind
// of event has a holding register, so events that meet in one cycle leave on
// later cycles, lowest kind first. An event that finds its kind still held
// is dropped, because the held one already sets the same status bit.
module ahn_err_hold
  import ahn_pkg::*;
#(
    parameter int unsigned KINDS = 2
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic       [KINDS-1:0] i_valid,
    input  err_event_t [KINDS-1:0] i_event,
    output logic                   o_valid,
    output err_event_t             o_event
);

  logic       [KINDS-1:0] held_r;
  err_event_t [KINDS-1:0] held_event_r;
  logic       [KINDS-1:0] waiting;
  err_event_t [KINDS-1:0] waiting_event;
  logic       [KINDS-1:0] pick;

  always_comb begin
    for (int kind = 0; kind < KINDS; kind++) begin
      waiting[kind] = held_r[kind] || i_valid[kind];
      waiting_event[kind] = held_r[kind] ? held_event_r[kind] : i_event[kind];
    end
    pick = waiting & ~(waiting - 1'b1);
  end

  always_comb begin
    o_event = '0;
    for (int kind = 0; kind < KINDS; kind++) begin
      if (pick[kind]) begin
        o_event = waiting_event[kind];
      end
    end
    o_event.valid = 1'b1;
  end

  assign o_valid = (waiting != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= waiting & ~pick;
    end
  end

  always_ff @(posedge i_clk) begin
    held_event_r <= waiting_event;
  end

`ifndef SYNTHESIS
  a_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pick));
  a_pick_when_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (waiting != '0) |-> $onehot(pick));
`endif

endmodule

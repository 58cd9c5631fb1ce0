// Error output of a memory port. Events of different kinds that meet in one
// cycle leave one per cycle, lowest kind first, and each kind keeps up to two
// events waiting, the newest replacing the second. Memory errors carry a home
// ID, and we look up the line of that ID in the memory queue as they leave.
module ahn_mem_err
  import ahn_pkg::*;
#(
    parameter int unsigned KINDS = 2
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic       [KINDS-1:0] i_valid,
    input  err_event_t [KINDS-1:0] i_event,
    output id_t                    o_line_id,
    input  line_t                  i_line,
    output err_event_t             o_err
);

  logic       [KINDS-1:0] held_r;
  err_event_t [KINDS-1:0] held_event_r;
  logic       [KINDS-1:0] again_r;
  err_event_t [KINDS-1:0] again_event_r;
  logic       [KINDS-1:0] waiting;
  err_event_t [KINDS-1:0] waiting_event;
  logic       [KINDS-1:0] pick;
  logic                   out_valid;
  err_event_t             out_event;

  // Lowest waiting kind
  always_comb begin
    for (int kind = 0; kind < KINDS; kind++) begin
      waiting[kind] = held_r[kind] || i_valid[kind];
      waiting_event[kind] = held_r[kind] ? held_event_r[kind] : i_event[kind];
    end
    pick = waiting & ~(waiting - 1'b1);
  end

  always_comb begin
    out_event = '0;
    for (int kind = 0; kind < KINDS; kind++) begin
      if (pick[kind]) begin
        out_event = waiting_event[kind];
      end
    end
  end

  assign out_valid = waiting != '0;

  // Waiting events per kind
  // An event that meets a held one of its kind must still reach the log after
  // it, or the log would miss the overflow that the second error causes.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r  <= '0;
      again_r <= '0;
    end else begin
      for (int kind = 0; kind < KINDS; kind++) begin
        if (held_r[kind] && pick[kind]) begin
          held_r[kind]  <= again_r[kind] || i_valid[kind];
          again_r[kind] <= again_r[kind] && i_valid[kind];
        end else if (held_r[kind]) begin
          again_r[kind] <= again_r[kind] || i_valid[kind];
        end else begin
          held_r[kind] <= i_valid[kind] && !pick[kind];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int kind = 0; kind < KINDS; kind++) begin
      if (held_r[kind] && pick[kind]) begin
        held_event_r[kind] <= again_r[kind] ? again_event_r[kind] : i_event[kind];
      end else if (!held_r[kind]) begin
        held_event_r[kind] <= i_event[kind];
      end
      if (i_valid[kind]) begin
        again_event_r[kind] <= i_event[kind];
      end
    end
  end

  // Line lookup and output register
  assign o_line_id = out_event.txn_id[ID_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_err <= '0;
    end else begin
      o_err <= out_event;
      o_err.valid <= out_valid;
      if (out_event.code inside {ERR_MEM_READ, ERR_MEM_WRITE}) begin
        o_err.addr <= {i_line, LINE_OFFSET_W'(0)};
      end else begin
        o_err.addr <= '0;
      end
    end
  end

`ifndef SYNTHESIS
  a_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pick));
  a_pick_when_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (waiting != '0) |-> $onehot(pick));
  a_again_behind_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (again_r & ~held_r) == '0);
`endif

endmodule

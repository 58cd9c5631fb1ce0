// Read side of the AXI memory port. A FIFO per ARID keeps the home IDs that
// share it in AR order, and every R beat is matched to the head of its ARID.
// Beats go into the data buffer at memory rank, and a read is done at its
// second beat or at an RLAST that comes early. A burst whose second beat
// lacks RLAST has the rest of its beats dropped, up to the one with RLAST.
module ahn_memport_axi_read
  import ahn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Reads as they issue and as their AR is taken
    input logic i_issue,
    input id_t  i_issue_id,
    input logic i_ar_take,
    input id_t  i_ar_home,

    // AXI4 read data
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,
    input  logic  [AXI_RID_W-1:0] i_axi_rid,
    input  data_t                 i_axi_rdata,
    /* verilator lint_off UNUSEDSIGNAL */  // OKAY and EXOKAY are alike for normal accesses
    input  logic  [          1:0] i_axi_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  i_axi_rlast,

    // Read beats into the data buffer
    output logic  o_mem_valid,
    output id_t   o_mem_id,
    output logic  o_mem_beat,
    output data_t o_mem_data,
    input  logic  i_mem_ready,

    // Reads done
    output logic     o_done,
    output id_t      o_done_id,
    output logic     o_done_err,
    output id_mask_t o_waiting,

    // Beats on an ARID with nothing outstanding, and RLAST on the wrong beat
    output logic                 o_protocol_err,
    output logic [AXI_RID_W-1:0] o_protocol_rid
);

  localparam int unsigned ALIAS_W = ID_W - AXI_RID_W;
  localparam int unsigned NUM_RID = 1 << AXI_RID_W;

  typedef logic [ALIAS_W-1:0] alias_t;

  // ------------------------------------------------------------------
  // Beat register
  // ------------------------------------------------------------------

  // One register stage on R, so RREADY depends on no input.
  logic                  r_valid_r;
  logic  [AXI_RID_W-1:0] r_id_r;
  data_t                 r_data_r;
  logic                  r_err_r;
  logic                  r_last_r;
  logic                  r_take;

  assign o_axi_rready = i_rst_n && (!r_valid_r || r_take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
    end else if (o_axi_rready) begin
      r_valid_r <= i_axi_rvalid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_axi_rready && i_axi_rvalid) begin
      r_id_r   <= i_axi_rid;
      r_data_r <= i_axi_rdata;
      r_err_r  <= i_axi_rresp[1];
      r_last_r <= i_axi_rlast;
    end
  end

  // ------------------------------------------------------------------
  // Order per ARID
  // ------------------------------------------------------------------

  // Each FIFO is as deep as the number of home IDs that share its ARID (two
  // or one), so it cannot overflow.
  logic                 pop;
  alias_t [NUM_RID-1:0] head;
  logic   [NUM_RID-1:0] empty;

  for (genvar rid = 0; rid < NUM_RID; rid++) begin : g_order
    localparam int unsigned DEPTH = (NUM_ID - 1 - rid) / NUM_RID + 1;

    logic                       order_push;
    logic                       order_pop;
    logic                       full;
    logic [$clog2(DEPTH+1)-1:0] count;

    assign order_push = i_ar_take && (i_ar_home[AXI_RID_W-1:0] == AXI_RID_W'(rid));
    assign order_pop  = pop && (r_id_r == AXI_RID_W'(rid));

    ahn_fifo #(
        .WIDTH(ALIAS_W),
        .DEPTH(DEPTH)
    ) u_order (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (order_push),
        .i_data (i_ar_home[ID_W-1-:ALIAS_W]),
        .i_pop  (order_pop),
        .o_data (head[rid]),
        .o_empty(empty[rid]),
        .o_full (full),
        .o_count(count)
    );

    logic unused_status;
    assign unused_status = ^{full, count};
  end

  // ------------------------------------------------------------------
  // Beat matching
  // ------------------------------------------------------------------

  logic     [NUM_RID-1:0] drain_r;
  id_mask_t               wait_r;
  id_mask_t               half_r;
  id_mask_t               err_r;
  logic                   drain;
  logic                   expected;
  id_t                    home;
  logic                   second;
  logic                   accept;
  logic                   short_burst;
  logic                   long_burst;

  // A beat on a draining ARID belongs to a burst that is already done
  assign drain = drain_r[r_id_r];
  assign expected = !empty[r_id_r] && !drain;
  assign home = {head[r_id_r], r_id_r};
  assign second = half_r[home];
  assign r_take = r_valid_r && (!expected || i_mem_ready);
  assign accept = r_valid_r && expected && i_mem_ready;
  assign short_burst = accept && !second && r_last_r;
  assign long_burst = accept && second && !r_last_r;
  assign pop = accept && (second || r_last_r);

  assign o_mem_valid = r_valid_r && expected;
  assign o_mem_id = home;
  assign o_mem_beat = second;
  assign o_mem_data = r_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_r <= '0;
    end else begin
      for (int rid = 0; rid < NUM_RID; rid++) begin
        if (r_id_r == AXI_RID_W'(rid)) begin
          if (long_burst) begin
            drain_r[rid] <= 1'b1;
          end else if (r_valid_r && drain && r_last_r) begin
            drain_r[rid] <= 1'b0;
          end
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Per-ID progress
  // ------------------------------------------------------------------

  id_mask_t wait_nxt;
  id_mask_t half_nxt;
  id_mask_t err_nxt;

  always_comb begin
    wait_nxt = wait_r;
    half_nxt = half_r;
    err_nxt  = err_r;

    if (accept) begin
      err_nxt[home] = err_r[home] || r_err_r;
      if (pop) begin
        wait_nxt[home] = 1'b0;
        half_nxt[home] = 1'b0;
      end else begin
        half_nxt[home] = 1'b1;
      end
    end

    // An issued ID has nothing in flight, so the issue goes last
    if (i_issue) begin
      wait_nxt[i_issue_id] = 1'b1;
      half_nxt[i_issue_id] = 1'b0;
      err_nxt[i_issue_id]  = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
      half_r <= '0;
      err_r  <= '0;
    end else begin
      wait_r <= wait_nxt;
      half_r <= half_nxt;
      err_r  <= err_nxt;
    end
  end

  // A burst cut short by RLAST leaves the second beat of the line unwritten,
  // so the read is done with an error as for SLVERR.
  assign o_done = pop;
  assign o_done_id = home;
  assign o_done_err = err_r[home] || r_err_r || short_burst;
  assign o_waiting = wait_r;

  assign o_protocol_err = (r_valid_r && !drain && empty[r_id_r]) || short_burst || long_burst;
  assign o_protocol_rid = r_id_r;

`ifndef SYNTHESIS
  a_issue_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> !wait_r[i_issue_id]);
  a_beat_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mem_valid |-> wait_r[home]);
  a_mem_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mem_valid && !i_mem_ready |=> o_mem_valid && $stable(
      {o_mem_id, o_mem_beat, o_mem_data}
  ));
  a_no_issue_on_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop && i_issue |-> i_issue_id != home);
`endif

endmodule

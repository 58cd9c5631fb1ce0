// Hazard CAM at four entries on two lines, started from reset
module ahn_hazard_formal
  import ahn_pkg::*;
(
    input logic           i_clk,
    input logic           i_rst_n,
    input logic           i_alloc_valid,
    input alloc_t         i_alloc,
    input logic           i_lookup_ready,
    input logic           i_sf_rsp_valid,
    input sf_rsp_t        i_sf_rsp,
    input logic           i_retire_valid,
    input retire_t        i_retire,
    input logic           i_search_valid,
    input hazard_search_t i_search
);

  logic started = 1'b0;

  logic [NUM_REQ_ID-1:0] live_r;
  logic [NUM_REQ_ID-1:0] sent_r;
  logic [NUM_REQ_ID-1:0] answered_r;
  logic lookup_valid;
  sf_req_t lookup;
  logic alloc_known;
  logic response_known;
  logic retire_known;
  logic response_lookup;

  always_ff @(posedge i_clk) begin
    started <= 1'b1;
  end

  // Tracker and filter side of each ID
  assign alloc_known = i_alloc.id < ID_W'(NUM_REQ_ID);
  assign response_known = i_sf_rsp.id < ID_W'(NUM_REQ_ID);
  assign retire_known = i_retire.id < ID_W'(NUM_REQ_ID);
  assign response_lookup = i_sf_rsp_valid && (i_sf_rsp.op == SF_OP_LOOKUP);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r     <= '0;
      sent_r     <= '0;
      answered_r <= '0;
    end else begin
      if (lookup_valid && i_lookup_ready) begin
        sent_r[lookup.id] <= 1'b1;
      end
      if (response_lookup) begin
        answered_r[i_sf_rsp.id] <= 1'b1;
      end
      if (i_retire_valid && retire_known) begin
        live_r[i_retire.id]     <= 1'b0;
        sent_r[i_retire.id]     <= 1'b0;
        answered_r[i_retire.id] <= 1'b0;
      end
      if (i_alloc_valid) begin
        live_r[i_alloc.id] <= 1'b1;
      end
    end
  end

  // Reset first, then allocs on free IDs of two lines, one response per
  // lookup after it left, and retires of answered heads only
  always_comb begin
    if (!started) begin
      assume (!i_rst_n);
    end
    if (i_alloc_valid) begin
      assume (alloc_known && !live_r[i_alloc.id]);
      assume (i_alloc.addr[PA_W-1:LINE_OFFSET_W+1] == '0);
    end
    if (response_lookup) begin
      assume (response_known && sent_r[i_sf_rsp.id] && !answered_r[i_sf_rsp.id]);
    end
    if (i_retire_valid && retire_known) begin
      assume (answered_r[i_retire.id]);
    end
  end

  // Invariants for the induction step
  localparam int unsigned ENTRIES = NUM_REQ_ID;

  logic [ENTRIES-1:0] behind;
  logic [ENTRIES-1:0] in_register;
  int unsigned distance[ENTRIES];

  always_comb begin
    for (int j = 0; j < ENTRIES; j++) begin
      behind[j] = 1'b0;
      for (int k = 0; k < ENTRIES; k++) begin
        behind[j] = behind[j] || u_hazard.order_ahead_r[k][j];
      end
      in_register[j] = u_hazard.lookup_valid_r && (u_hazard.lookup_id_r == ID_W'(j));
      if (ID_W'(j) > u_hazard.pick_pointer_r) begin
        distance[j] = j - 32'(u_hazard.pick_pointer_r);
      end else begin
        distance[j] = j + ENTRIES - 32'(u_hazard.pick_pointer_r);
      end
    end
  end

  always_comb begin
    if (started) begin
      assert (u_hazard.pick_pointer_r < ID_W'(ENTRIES));
      if (u_hazard.lookup_valid_r) begin
        assert (u_hazard.lookup_id_r < ID_W'(ENTRIES));
        assert (u_hazard.lookup_request_r.line == u_hazard.order_line_r[u_hazard.lookup_id_r]);
      end
      for (int j = 0; j < ENTRIES; j++) begin
        assert (u_hazard.valid_r[j] == live_r[j]);
        assert (u_hazard.order_live_r[j] == live_r[j]);
        assert (u_hazard.order_sent_r[j] == sent_r[j]);
        assert (u_hazard.looked_up_r[j] == answered_r[j]);
        assert (!answered_r[j] || sent_r[j]);
        assert (!sent_r[j] || (live_r[j] && u_hazard.head_r[j]));
        assert (u_hazard.tail_r[j] == (live_r[j] && !behind[j]));
        if (live_r[j]) begin
          assert (u_hazard.request_r[j].line == u_hazard.order_line_r[j]);
          assert (u_hazard.head_r[j] == (u_hazard.order_ahead_r[j] == '0));
        end else begin
          assert (!u_hazard.head_r[j] && !u_hazard.lookup_pending_r[j]);
          assert (u_hazard.order_ahead_r[j] == '0);
        end
        if (live_r[j] && !u_hazard.tail_r[j]) begin
          assert (u_hazard.next_r[j] < ID_W'(ENTRIES));
          assert (u_hazard.order_ahead_r[u_hazard.next_r[j]] ==
                  (u_hazard.order_ahead_r[j] | (ENTRIES'(1) << j)));
        end
        for (int k = 0; k < ENTRIES; k++) begin
          if (u_hazard.order_ahead_r[j][k]) begin
            assert (live_r[k] && (k != j) && !u_hazard.order_ahead_r[k][j]);
            assert (u_hazard.order_line_r[k] == u_hazard.order_line_r[j]);
          end
          if (live_r[j] && live_r[k] && (k != j) &&
              (u_hazard.order_line_r[k] == u_hazard.order_line_r[j])) begin
            assert (u_hazard.order_ahead_r[j][k] || u_hazard.order_ahead_r[k][j]);
          end
          for (int m = 0; m < ENTRIES; m++) begin
            if (u_hazard.order_ahead_r[j][k] && u_hazard.order_ahead_r[k][m]) begin
              assert (u_hazard.order_ahead_r[j][m]);
            end
          end
        end

        // A free entry is pending or in the output register, and the wait
        // plus its distance from the pick pointer stays within ENTRIES
        assert (!u_hazard.lookup_pending_r[j] || (u_hazard.order_free[j] && !in_register[j]));
        assert (!in_register[j] || u_hazard.order_free[j]);
        assert (!u_hazard.order_free[j] || u_hazard.lookup_pending_r[j] || in_register[j]);
        assert (u_hazard.order_wait_r[j] <= ENTRIES);
        if (!sent_r[j] && !u_hazard.order_free[j]) begin
          assert (u_hazard.order_wait_r[j] == '0);
        end
        if (u_hazard.lookup_pending_r[j]) begin
          assert (32'(u_hazard.order_wait_r[j]) + distance[j] <= ENTRIES);
        end
      end
    end
  end

  ahn_hazard u_hazard (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_alloc_valid (i_alloc_valid),
      .i_alloc       (i_alloc),
      .o_lookup_valid(lookup_valid),
      .o_lookup      (lookup),
      .i_lookup_ready(i_lookup_ready),
      .i_sf_rsp_valid(i_sf_rsp_valid),
      .i_sf_rsp      (i_sf_rsp),
      .i_retire_valid(i_retire_valid),
      .i_retire      (i_retire),
      .i_search_valid(i_search_valid),
      .i_search      (i_search),
      .o_found_valid (),
      .o_found       (),
      .o_waiter_part (),
      .o_waiter_top  ()
  );

endmodule

// Snoop filter at two rows (four sets), checked on one way of one set that
// the solver picks
module ahn_sf_formal
  import ahn_pkg::*;
  import ahn_sf_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_lookup_valid,
    input sf_req_t                   i_lookup,
    input logic                      i_update_valid,
    input sf_req_t                   i_update,
    input binv_slot_t [NUM_BINV-1:0] i_binv_slots,
    input logic       [NUM_BINV-1:0] i_binv_free,
    input logic       [NUM_BINV-1:0] i_binv_retire,
    input sf_ctrl_t                  i_ctrl,
    input sf_set_t                   i_check_set,
    input sf_way_t                   i_check_way
);

  localparam int unsigned ROWS = 2;
  localparam int unsigned SETS = 2 * ROWS;
  localparam int unsigned COLUMNS = SF_MACRO_W / SF_COLUMN_W;
  localparam int unsigned DEPTH = SF_WRITE_QUEUE_DEPTH;

  logic started = 1'b0;
  sf_set_t check_set_r;
  sf_way_t check_way_r;

  always_ff @(posedge i_clk) begin
    started <= 1'b1;
    check_set_r <= i_check_set;
    check_way_r <= i_check_way;
  end

  // Reset first, requests only to the sets that exist, and one checked way
  // for the whole run
  always_comb begin
    if (!started) begin
      assume (!i_rst_n);
    end else begin
      assume ((i_check_set == check_set_r) && (i_check_way == check_way_r));
    end
    assume (i_check_set < sf_set_t'(SETS));
    assume (line_set(i_lookup.line) < sf_set_t'(SETS));
    assume (line_set(i_update.line) < sf_set_t'(SETS));
  end

  /* verilator lint_off PINCONNECTEMPTY */
  ahn_sf #(
      .ROWS(ROWS)
  ) u_sf (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_lookup_valid(i_lookup_valid),
      .i_lookup      (i_lookup),
      .o_lookup_ready(),
      .i_update_valid(i_update_valid),
      .i_update      (i_update),
      .o_update_ready(),
      .o_rsp_valid   (),
      .o_rsp         (),
      .o_victim_valid(),
      .o_victim      (),
      .i_binv_slots  (i_binv_slots),
      .i_binv_free   (i_binv_free),
      .i_binv_retire (i_binv_retire),
      .o_init_done   (),
      .o_stat        (),
      .i_ctrl        (i_ctrl),
      .o_err         ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Last write to the checked way, taken where S4 queues it
  logic check_push;
  sf_entry_t last_r;
  sf_entry_t last;

  assign check_push = u_sf.s4_push && (u_sf.s4_op_r.set == i_check_set) &&
                      (u_sf.s4_write_way_r == i_check_way);
  assign last = check_push ? u_sf.s4_new_entry : last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || u_sf.start_init) begin
      last_r <= '0;
    end else if (check_push) begin
      last_r <= u_sf.s4_new_entry;
    end
  end

  // The property: S3 sees the last write to the way
  always_comb begin
    if (i_rst_n && started && u_sf.s3_valid_r && (u_sf.s3_op_r.set == i_check_set)) begin
      assert (u_sf.u_s3.way_entry[i_check_way] == last);
    end
  end

  // Newest queued write to the checked way
  logic queue_match;
  sf_entry_t queue_entry;
  sf_word_t queue_word;

  always_comb begin
    queue_match = 1'b0;
    queue_entry = '0;
    queue_word  = '0;
    for (int index = 0; index < DEPTH; index++) begin
      if (u_sf.u_wq.write_r[index].valid && (u_sf.u_wq.write_r[index].set == i_check_set) &&
          (u_sf.u_wq.write_r[index].way == i_check_way)) begin
        queue_match = 1'b1;
        queue_entry = u_sf.u_wq.write_r[index].entry;
        queue_word  = u_sf.u_wq.word_r[index];
      end
    end
  end

  function automatic logic op_in_range(input sf_op_t op);
    op_in_range = (op.set < sf_set_t'(SETS)) &&
        ((op.kind == SF_KIND_CLEAR) || (line_set(op.req.line) == op.set));
  endfunction

  function automatic logic replay_in(input logic valid, input sf_op_t op);
    replay_in = valid && op.replay;
  endfunction

  function automatic logic parked(input sf_park_t index);
    parked = u_sf.u_park.valid_r[index] && u_sf.u_park.inflight_r[index];
  endfunction

  function automatic logic apart(input logic first_valid, input sf_op_t first,
                                 input logic second_valid, input sf_op_t second);
    apart = !(replay_in(first_valid, first) && replay_in(second_valid, second)) ||
        (first.park_index != second.park_index);
  endfunction

  function automatic logic replay_parked(input logic valid, input sf_op_t op);
    replay_parked = !replay_in(valid, op) || ((op.kind == SF_KIND_LOOKUP) && parked(op.park_index));
  endfunction

  // Invariants an induction needs, checked within the bound as well. Every
  // set in flight exists, because the macros decode only the row bits they
  // have, so a larger set would write another set's row.
  logic initializing;

  assign initializing = u_sf.u_array.init_busy_r;

  always_comb begin
    if (i_rst_n && started) begin
      assert (int'(u_sf.u_wq.count_r) <= DEPTH);
      for (int index = 0; index < DEPTH; index++) begin
        assert (u_sf.u_wq.write_r[index].valid == (index < int'(u_sf.u_wq.count_r)));
      end
      assert (!queue_match || ((queue_entry == last_r) && (queue_word == sf_word_encode(last_r))));
      assert (!(u_sf.scrub_valid_r && (u_sf.scrub_r.set == i_check_set) &&
                (u_sf.scrub_r.way == i_check_way)) || (u_sf.scrub_r.entry == last_r));
      for (int index = 0; index < DEPTH; index++) begin
        assert (!u_sf.u_wq.write_r[index].valid || (u_sf.u_wq.write_r[index].set < sf_set_t'(SETS)));
      end
      for (int index = 0; index < SF_PARK_DEPTH; index++) begin
        assert (!u_sf.u_park.valid_r[index] ||
                (line_set(u_sf.u_park.req_r[index].line) < sf_set_t'(SETS)));
      end
      for (int index = 0; index < SF_POISON_ENTRIES; index++) begin
        assert (u_sf.u_poison.poison_r[index].set < sf_set_t'(SETS));
      end
      for (int index = 0; index < SF_PARK_DEPTH; index++) begin
        for (int other = 0; other < SF_PARK_DEPTH; other++) begin
          assert ((index == other) || !u_sf.u_park.valid_r[index] || !u_sf.u_park.valid_r[other] ||
                  (u_sf.u_park.older_r[index][other] != u_sf.u_park.older_r[other][index]));
        end
      end
      assert (int'(u_sf.park_free_count) >= int'(u_sf.new_lookups_in_flight));
      assert (replay_parked(u_sf.s2_valid_r, u_sf.s2_op_r));
      assert (replay_parked(u_sf.s3_valid_r, u_sf.s3_op_r));
      assert (replay_parked(u_sf.s4_valid_r, u_sf.s4_op_r));
      assert (apart(u_sf.s2_valid_r, u_sf.s2_op_r, u_sf.s3_valid_r, u_sf.s3_op_r));
      assert (apart(u_sf.s2_valid_r, u_sf.s2_op_r, u_sf.s4_valid_r, u_sf.s4_op_r));
      assert (apart(u_sf.s3_valid_r, u_sf.s3_op_r, u_sf.s4_valid_r, u_sf.s4_op_r));
      assert (!u_sf.scrub_valid_r || (u_sf.scrub_r.set < sf_set_t'(SETS)));
      assert (!u_sf.s2_valid_r || op_in_range(u_sf.s2_op_r));
      assert (!u_sf.s3_valid_r || op_in_range(u_sf.s3_op_r));
      assert (!u_sf.s4_valid_r || op_in_range(u_sf.s4_op_r));
      assert (!initializing || ((last_r == '0) && (u_sf.u_wq.count_r == '0) &&
                                !u_sf.scrub_valid_r && !u_sf.s2_valid_r && !u_sf.s3_valid_r &&
                                !u_sf.s4_valid_r));
    end
  end

  // The macro word of the checked way, once no queued write covers it
  for (genvar bank = 0; bank < SF_BANKS; bank++) begin : g_bank
    for (genvar way = 0; way < SF_WAYS; way++) begin : g_way
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        always_comb begin
          if (i_rst_n && started && (i_check_set[0] == 1'(bank)) && (i_check_way == SF_WAY_W'(way)) &&
              !queue_match &&
              (!initializing || (SF_ROW_W'(i_check_set >> 1) < u_sf.u_array.init_row_r))) begin
            assert (u_sf.u_array.g_bank[bank].g_way[way].g_column[column].u_ram.g_array.storage[
                    i_check_set[1]] == sf_word_encode(last_r) [column*SF_COLUMN_W+:SF_COLUMN_W]);
          end
        end
      end
    end
  end

endmodule

// Line hazard CAM with per-line wait chains
//
// Every admitted request is written into the CAM on its own ID in the cycle its
// alloc arrives. Only the tail of a line's chain takes part in the insert
// compare, so a hit links the request behind exactly one entry and a miss makes
// it the head of a new chain. Heads send one lookup each to the filter, and a
// retiring head hands the line to its successor, which then sends its own
// lookup. Back-invalidation slots search the CAM for a head on their line that
// has already passed its lookup. Every entry also keeps the partitions of the
// later requests of other partitions on its line, and those of the class 3
// ones among them, for the memory scheduler.
module ahn_hazard
  import ahn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic   i_alloc_valid,
    input alloc_t i_alloc,

    output logic    o_lookup_valid,
    output sf_req_t o_lookup,
    input  logic    i_lookup_ready,

    input logic    i_sf_rsp_valid,
    input sf_rsp_t i_sf_rsp,

    input logic    i_retire_valid,
    input retire_t i_retire,

    input  logic           i_search_valid,
    input  hazard_search_t i_search,
    output logic           o_found_valid,
    output hazard_found_t  o_found,

    // Partitions waiting behind each request ID
    output logic [NUM_REQ_ID-1:0][NUM_PART-1:0] o_waiter_part,
    output logic [NUM_REQ_ID-1:0][NUM_PART-1:0] o_waiter_top
);

  // Back-invalidation IDs never insert, so the CAM holds the request IDs only.
  localparam int unsigned ENTRIES = NUM_REQ_ID;

  typedef struct packed {
    line_t   line;
    req_op_e opcode;
    rn_t     rn;
    part_t   part_id;
    logic    below_min;
    logic    stash;
  } request_t;

  localparam int unsigned REQUEST_W = $bits(request_t);

  function automatic logic [ENTRIES-1:0] first_one(input logic [ENTRIES-1:0] bits);
    logic [ENTRIES-1:0] lower;
    lower = bits << 1;
    for (int shift = 1; shift < ENTRIES; shift = shift * 2) begin
      lower = lower | (lower << shift);
    end
    return bits & ~lower;
  endfunction

  // Entry state
  logic [ENTRIES-1:0] valid_r;
  logic [ENTRIES-1:0] head_r;
  logic [ENTRIES-1:0] tail_r;
  logic [ENTRIES-1:0] lookup_pending_r;
  logic [ENTRIES-1:0] looked_up_r;
  id_t [ENTRIES-1:0] next_r;
  request_t [ENTRIES-1:0] request_r;
  logic [ENTRIES-1:0][NUM_PART-1:0] waiter_part_r;
  logic [ENTRIES-1:0][NUM_PART-1:0] waiter_top_r;

  // Insert
  logic insert_valid;
  id_t insert_id;
  request_t insert_request;
  logic insert_top;

  // Lookup output
  logic lookup_valid_r;
  id_t lookup_id_r;
  request_t lookup_request_r;
  id_t pick_pointer_r;

  // Search answer
  logic found_valid_r;
  hazard_found_t found_r;

  logic [ENTRIES-1:0] insert_select;
  logic [ENTRIES-1:0] retire_select;
  logic [ENTRIES-1:0] response_select;
  logic [ENTRIES-1:0] line_hit;
  logic [ENTRIES-1:0] tail_match;
  logic [ENTRIES-1:0] mark_select;
  logic [ENTRIES-1:0] link_select;
  logic [ENTRIES-1:0] search_match;
  logic insert_linked;
  logic insert_new_head;

  logic wake_valid;
  id_t wake_id;
  logic [ENTRIES-1:0] wake_select;

  logic [ENTRIES-1:0] lookup_ready;
  logic [ENTRIES-1:0] pick_above;
  logic [ENTRIES-1:0] pick_select;
  id_t pick_id;
  logic [REQUEST_W-1:0] pick_request;
  logic lookup_free;
  logic pending_any;
  logic lookup_from_pending;
  logic lookup_from_insert;

  id_t search_id;

  // Incoming alloc
  // The ingress registers its alloc, so we compare it against the CAM in the
  // cycle it arrives instead of registering it again here.
  assign insert_valid = i_alloc_valid && (i_alloc.id < ID_W'(ENTRIES));
  assign insert_id = i_alloc.id;

  // A stash with a valid target looks the line up as a read by the target
  always_comb begin
    insert_request.line = pa_line(i_alloc.addr);
    insert_request.opcode = i_alloc.opcode;
    insert_request.rn = i_alloc.stash_valid ? i_alloc.stash_rn : i_alloc.rn;
    insert_request.part_id = i_alloc.part_id;
    insert_request.below_min = i_alloc.below_min;
    insert_request.stash = i_alloc.stash_valid;
  end

  assign insert_top = qos_class(i_alloc.qos) == class_t'(TOP_CLASS);

  // Per-entry compare and decode
  // Compare and link share one cycle, because each match bit drives the link
  // write of its own entry with no encode. The next insert then sees this one
  // in the CAM without a bypass. A tail that retires in the insert cycle is left
  // out of the link, because it can no longer wake a successor, and the new
  // request becomes the head instead. The same line compare marks every
  // earlier entry of another partition, except one retiring now, whose ID
  // could pass the mark to its next user.
  always_comb begin
    for (int j = 0; j < ENTRIES; j++) begin
      insert_select[j] = insert_valid && (insert_id == ID_W'(j));
      retire_select[j] = i_retire_valid && (i_retire.id == ID_W'(j));
      response_select[j] = i_sf_rsp_valid && (i_sf_rsp.op == SF_OP_LOOKUP)
          && (i_sf_rsp.id == ID_W'(j));
      line_hit[j] = valid_r[j] && (request_r[j].line == insert_request.line);
      tail_match[j] = line_hit[j] && tail_r[j];
      link_select[j] = insert_valid && tail_match[j] && !retire_select[j];
      mark_select[j] = insert_valid && line_hit[j] && !retire_select[j] &&
                       (request_r[j].part_id != insert_request.part_id);
    end
  end

  assign insert_linked   = |link_select;
  assign insert_new_head = insert_valid && !insert_linked;

  // Wake the successor of a retiring head
  always_comb begin
    wake_valid = 1'b0;
    wake_id = '0;
    for (int j = 0; j < ENTRIES; j++) begin
      if (retire_select[j] && valid_r[j] && !tail_r[j]) begin
        wake_valid = 1'b1;
        wake_id = wake_id | next_r[j];
      end
    end
    for (int j = 0; j < ENTRIES; j++) begin
      wake_select[j] = wake_valid && (wake_id == ID_W'(j));
    end
  end

  // Round-robin pick of a pending lookup
  always_comb begin
    for (int j = 0; j < ENTRIES; j++) begin
      lookup_ready[j] = lookup_pending_r[j];
      pick_above[j]   = ID_W'(j) > pick_pointer_r;
    end
    if ((lookup_ready & pick_above) != '0) begin
      pick_select = first_one(lookup_ready & pick_above);
    end else begin
      pick_select = first_one(lookup_ready);
    end
    pick_id = '0;
    pick_request = '0;
    for (int j = 0; j < ENTRIES; j++) begin
      if (pick_select[j]) begin
        pick_id = pick_id | ID_W'(j);
        pick_request = pick_request | REQUEST_W'(request_r[j]);
      end
    end
  end

  // A new head goes straight to the output only when nothing else is pending,
  // so the fast path never overtakes a waiting lookup.
  assign lookup_free = !lookup_valid_r || i_lookup_ready;
  assign pending_any = |lookup_ready;
  assign lookup_from_pending = lookup_free && pending_any;
  assign lookup_from_insert = lookup_free && !pending_any && insert_new_head;

  // Entry control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      head_r <= '0;
      tail_r <= '0;
      lookup_pending_r <= '0;
      looked_up_r <= '0;
    end else begin
      for (int j = 0; j < ENTRIES; j++) begin
        if (response_select[j]) begin
          looked_up_r[j] <= 1'b1;
        end

        if (link_select[j]) begin
          tail_r[j] <= 1'b0;
        end

        if (wake_select[j]) begin
          head_r[j] <= 1'b1;
          lookup_pending_r[j] <= 1'b1;
        end

        if (lookup_from_pending && pick_select[j]) begin
          lookup_pending_r[j] <= 1'b0;
        end

        if (retire_select[j]) begin
          valid_r[j] <= 1'b0;
          head_r[j] <= 1'b0;
          tail_r[j] <= 1'b0;
          lookup_pending_r[j] <= 1'b0;
          looked_up_r[j] <= 1'b0;
        end

        if (insert_select[j]) begin
          valid_r[j] <= 1'b1;
          head_r[j] <= !insert_linked;
          tail_r[j] <= 1'b1;
          lookup_pending_r[j] <= !insert_linked && !lookup_from_insert;
          looked_up_r[j] <= 1'b0;
        end
      end
    end
  end

  // Waiter marks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiter_part_r <= '0;
      waiter_top_r  <= '0;
    end else begin
      for (int j = 0; j < ENTRIES; j++) begin
        if (insert_select[j] || retire_select[j]) begin
          waiter_part_r[j] <= '0;
          waiter_top_r[j]  <= '0;
        end else if (mark_select[j]) begin
          waiter_part_r[j][insert_request.part_id] <= 1'b1;
          if (insert_top) begin
            waiter_top_r[j][insert_request.part_id] <= 1'b1;
          end
        end
      end
    end
  end

  assign o_waiter_part = waiter_part_r;
  assign o_waiter_top  = waiter_top_r;

  // Entry payload and links
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < ENTRIES; j++) begin
      if (insert_select[j]) begin
        request_r[j] <= insert_request;
      end
      if (link_select[j]) begin
        next_r[j] <= insert_id;
      end
    end
  end

  // Lookup output register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_valid_r <= 1'b0;
      pick_pointer_r <= ID_W'(ENTRIES - 1);
    end else begin
      if (lookup_free) begin
        lookup_valid_r <= lookup_from_pending || lookup_from_insert;
      end
      if (lookup_from_pending) begin
        pick_pointer_r <= pick_id;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (lookup_from_pending) begin
      lookup_id_r <= pick_id;
      lookup_request_r <= request_t'(pick_request);
    end else if (lookup_from_insert) begin
      lookup_id_r <= insert_id;
      lookup_request_r <= insert_request;
    end
  end

  always_comb begin
    o_lookup = '0;
    o_lookup.op = SF_OP_LOOKUP;
    o_lookup.id = lookup_id_r;
    o_lookup.line = lookup_request_r.line;
    o_lookup.opcode = lookup_request_r.opcode;
    o_lookup.rn = lookup_request_r.rn;
    o_lookup.part_id = lookup_request_r.part_id;
    o_lookup.below_min = lookup_request_r.below_min;
    o_lookup.stash = lookup_request_r.stash;
  end

  assign o_lookup_valid = lookup_valid_r;

  // Search for a looked-up head
  // A lookup response in the search cycle counts, and a head retiring in that
  // cycle does not, so a slot never waits for a retire it has already missed.
  always_comb begin
    search_id = '0;
    for (int j = 0; j < ENTRIES; j++) begin
      search_match[j] = valid_r[j] && head_r[j] && (looked_up_r[j] || response_select[j])
          && !retire_select[j] && (request_r[j].line == i_search.line);
      if (search_match[j]) begin
        search_id = search_id | ID_W'(j);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      found_valid_r <= 1'b0;
    end else begin
      found_valid_r <= i_search_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_search_valid) begin
      found_r.slot <= i_search.slot;
      found_r.hit  <= search_match != '0;
      found_r.id   <= search_id;
    end
  end

  assign o_found_valid = found_valid_r;
  assign o_found = found_r;

  // Unused alloc and response fields
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the line, the lookup fields and the ID of an alloc are kept here.
  logic unused_alloc;
  assign unused_alloc = ^{i_alloc.src_id, i_alloc.txn_id, i_alloc.size, i_alloc.addr[LINE_OFFSET_W-1:0],
                          i_alloc.qos[QOS_W-CLASS_W-1:0], i_alloc.exp_comp_ack, i_alloc.excl, i_alloc.snoop_me,
                          i_alloc.stash_nid_valid, i_alloc.stash_nid};
  // The hazard only needs to know that a head's lookup has completed.
  logic unused_response;
  assign unused_response = ^{i_sf_rsp.hit, i_sf_rsp.state, i_sf_rsp.owner, i_sf_rsp.presence,
                             i_sf_rsp.broadcast, i_sf_rsp.dropped, i_sf_rsp.retry};
  // Retire bookkeeping by partition and class belongs to admission.
  logic unused_retire;
  assign unused_retire = ^{i_retire.part_id, i_retire.req_class};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  logic [ENTRIES-1:0] line_match;
  logic search_single;
  logic lookup_stalled;
  logic retire_request;
  logic response_lookup;
  logic [ENTRIES-1:0] live_head;

  always_comb begin
    for (int j = 0; j < ENTRIES; j++) begin
      line_match[j] = valid_r[j] && (request_r[j].line == insert_request.line);
    end
  end

  assign search_single = $onehot0(search_match);
  assign lookup_stalled = o_lookup_valid && !i_lookup_ready;
  assign retire_request = i_retire_valid && (i_retire.id < ID_W'(ENTRIES));
  assign response_lookup = i_sf_rsp_valid && (i_sf_rsp.op == SF_OP_LOOKUP);
  assign live_head = valid_r & head_r;

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Insert
  a_alloc_id_range :
  assert property (i_alloc_valid |-> i_alloc.id < ID_W'(ENTRIES));

  a_insert_free_id :
  assert property (insert_valid |-> (valid_r & insert_select) == '0);

  a_one_tail_per_line :
  assert property (insert_valid |-> $onehot0(tail_match));

  a_new_head_alone :
  assert property (insert_new_head |-> (line_match & ~retire_select) == '0);

  // Lookup, response and retire order
  a_lookup_stable :
  assert property (lookup_stalled |=> o_lookup_valid && $stable(o_lookup));

  a_response_for_sent_lookup :
  assert property (response_lookup |-> (response_select & live_head & ~looked_up_r
                                        & ~lookup_pending_r) != '0);

  a_response_after_handshake :
  assert property (response_lookup |-> !(lookup_valid_r && (lookup_id_r == i_sf_rsp.id)));

  a_retire_looked_up_head :
  assert property (retire_request |-> (retire_select & live_head & looked_up_r) != '0);

  // Entry state
  a_pending_is_head :
  assert property ((lookup_pending_r & ~(live_head & ~looked_up_r)) == '0);

  a_looked_up_is_head :
  assert property ((looked_up_r & ~live_head) == '0);

  a_wake_not_pending :
  assert property ((wake_select & (lookup_pending_r | head_r)) == '0);

  a_one_found :
  assert property (i_search_valid |-> search_single);

  // Waiter marks
  for (genvar j = 0; j < ENTRIES; j++) begin : g_mark_check
    a_mark_live :
    assert property (!valid_r[j] |-> waiter_part_r[j] == '0 && waiter_top_r[j] == '0);

    a_mark_other_partition :
    assert property (valid_r[j] |-> !waiter_part_r[j][request_r[j].part_id]);

    a_mark_top_within_partitions :
    assert property ((waiter_top_r[j] & ~waiter_part_r[j]) == '0);

    a_mark_set :
    assert property (mark_select[j] |=> waiter_part_r[j][$past(insert_request.part_id)]);

    a_mark_not_retiring :
    assert property (retire_select[j] |=> waiter_part_r[j] == '0 && waiter_top_r[j] == '0);
  end

  // Chain order
  for (genvar j = 0; j < ENTRIES; j++) begin : g_chain_check
    a_chain_order :
    assert property (valid_r[j] && !tail_r[j] |-> (next_r[j] < ID_W'(ENTRIES))
                     && valid_r[next_r[j]] && !head_r[next_r[j]]
                     && (request_r[next_r[j]].line == request_r[j].line));
  end
`endif

  // Arrival order and release
  // These checks see the ports only. Simulation compiles them, and so does
  // make formal, which proves them at four entries. A request is behind every entry of its line that is still live
  // when it arrives, and its lookup may leave only once all of those have
  // retired. Once free to go, it leaves within ENTRIES cycles of lookup ready,
  // because the round-robin pick serves every other pending head at most once
  // before it.
`ifndef SYNTHESIS
  `define AHN_HAZARD_ORDER_CHECK
`endif
`ifdef FORMAL
  `define AHN_HAZARD_ORDER_CHECK
`endif
`ifdef AHN_HAZARD_ORDER_CHECK
  localparam int unsigned WAIT_W = $clog2(ENTRIES + 2);

  logic [ENTRIES-1:0] order_live_r;
  logic [ENTRIES-1:0] order_sent_r;
  line_t [ENTRIES-1:0] order_line_r;
  logic [ENTRIES-1:0][ENTRIES-1:0] order_ahead_r;
  logic [ENTRIES-1:0][WAIT_W-1:0] order_wait_r;
  logic [ENTRIES-1:0] order_alloc;
  logic [ENTRIES-1:0] order_retire;
  logic [ENTRIES-1:0] order_release;
  logic [ENTRIES-1:0] order_older;
  logic [ENTRIES-1:0] order_free;
  line_t order_alloc_line;
  logic order_handshake;

  assign order_handshake  = o_lookup_valid && i_lookup_ready;
  assign order_alloc_line = pa_line(i_alloc.addr);

  always_comb begin
    for (int j = 0; j < ENTRIES; j++) begin
      order_alloc[j] = i_alloc_valid && (i_alloc.id == ID_W'(j));
      order_retire[j] = i_retire_valid && (i_retire.id == ID_W'(j));
      order_release[j] = order_handshake && (o_lookup.id == ID_W'(j));
      order_older[j] = order_live_r[j] && !order_retire[j] && (order_line_r[j] == order_alloc_line);
      order_free[j] = order_live_r[j] && !order_sent_r[j] && (order_ahead_r[j] == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_live_r  <= '0;
      order_sent_r  <= '0;
      order_ahead_r <= '0;
      order_wait_r  <= '0;
    end else begin
      for (int j = 0; j < ENTRIES; j++) begin
        order_ahead_r[j] <= order_ahead_r[j] & ~order_retire;
        if (order_release[j]) begin
          order_sent_r[j] <= 1'b1;
        end
        if (order_free[j] && i_lookup_ready && !order_release[j]) begin
          order_wait_r[j] <= order_wait_r[j] + 1'b1;
        end
        if (order_retire[j]) begin
          order_live_r[j] <= 1'b0;
          order_sent_r[j] <= 1'b0;
          order_wait_r[j] <= '0;
        end
        if (order_alloc[j]) begin
          order_live_r[j]  <= 1'b1;
          order_sent_r[j]  <= 1'b0;
          order_ahead_r[j] <= order_older;
          order_wait_r[j]  <= '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < ENTRIES; j++) begin
      if (order_alloc[j]) begin
        order_line_r[j] <= order_alloc_line;
      end
    end
  end

  a_release_known_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !order_handshake || (o_lookup.id < ID_W'(ENTRIES)));
  for (genvar j = 0; j < ENTRIES; j++) begin : g_order_check
    a_release_once_in_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !order_release[j] || order_free[j]);
    a_release_line :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !order_release[j] || (o_lookup.line == order_line_r[j]));
    a_release_within :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) order_wait_r[j] <= WAIT_W'(ENTRIES));
  end
  `undef AHN_HAZARD_ORDER_CHECK
`endif

endmodule

// Filter S3. We rebuild the newest view of the set from the macro data and
// the writes still in flight, compare tags, check the back-invalidation slots
// and choose the way a miss allocates. The outcome is registered into S4 by
// the caller.
module ahn_sf_s3
  import ahn_pkg::*;
  import ahn_sf_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_valid,
    input  sf_op_t                                i_op,
    input  sf_entry_t  [         SF_WAYS-1:0]     i_ram_entry,
    input  sf_count_t  [         SF_WAYS-1:0]     i_ram_count,
    input  logic       [         SF_WAYS-1:0]     i_single,
    input  logic       [         SF_WAYS-1:0]     i_double,
    input  sf_write_t  [      SF_SOURCES-1:0]     i_source,
    input  sf_poison_t [SF_POISON_ENTRIES-1:0]    i_poison,
    input  logic                                  i_s4_double_valid,
    input  sf_set_t                               i_s4_set,
    input  sf_way_t                               i_s4_double_way,
    input  logic                                  i_overflow,
    input  logic                                  i_update_park_room,
    input  sf_way_t                               i_pointer,
    input  binv_slot_t [        NUM_BINV-1:0]     i_binv_slots,
    input  logic       [        NUM_BINV-1:0]     i_binv_free,
    input  logic                                  i_s4_victim_valid,
    input  binv_t                                 i_s4_victim_slot,
    input  line_t                                 i_s4_victim_line,
    output logic                                  o_hit,
    output sf_entry_t                             o_hit_entry,
    output sf_count_t                             o_hit_count,
    output logic                                  o_answer,
    output logic                                  o_park,
    output logic                                  o_park_slot,
    output logic                                  o_retry,
    output logic       [        NUM_BINV-1:0]     o_wait,
    output logic                                  o_broadcast,
    output logic                                  o_allocate,
    output logic                                  o_need_victim,
    output logic                                  o_write,
    output sf_way_t                               o_write_way,
    output binv_t                                 o_slot_index,
    output sf_entry_t                             o_victim_entry,
    output logic                                  o_new_double,
    output sf_way_t                               o_new_double_way,
    output logic                                  o_corrected,
    output sf_way_t                               o_corrected_way,
    output sf_entry_t                             o_corrected_entry,
    output sf_count_t                             o_corrected_count
);

  logic [SF_WAYS-1:0][SF_SOURCES-1:0] source_select;
  logic [SF_SOURCES-1:0] source_valid;
  sf_set_t [SF_SOURCES-1:0] source_set;
  sf_way_t [SF_SOURCES-1:0] source_way;
  sf_entry_t [SF_WAYS-1:0] way_entry;
  sf_count_t [SF_WAYS-1:0] way_count;
  sf_tag_t [SF_WAYS-1:0] way_tag;
  logic [SF_WAYS-1:0] way_bypassed;
  logic [SF_WAYS-1:0] way_single;
  logic [SF_WAYS-1:0] way_double;
  logic [SF_WAYS-1:0] way_poisoned;
  logic [SF_WAYS-1:0] way_usable;
  logic [SF_WAYS-1:0] way_valid;
  logic [SF_WAYS-1:0] way_tag_match;
  logic [SF_WAYS-1:0] way_hit;
  logic [SF_WAYS-1:0] way_corrected;
  logic [SF_WAYS-1:0] way_new_double;
  sf_way_t hit_way;
  logic alloc_found;
  logic [SF_WAYS-1:0] alloc_select;
  sf_way_t alloc_way;
  logic alloc_taken;
  logic [NUM_BINV-1:0] s4_slot_select;
  logic [NUM_BINV-1:0] free_slots;
  logic slot_found;
  logic set_poisoned;
  logic lookup_allocates;
  logic record_allocates;

  // The set and tag compares sit in modules that synthesis keeps apart. Their
  // outputs are almost never true under random simulation, and ABC stalls on
  // the entry muxes they steer when it sees both in one netlist.
  always_comb begin
    for (int unsigned index = 0; index < SF_SOURCES; index++) begin
      source_valid[index] = i_source[index].valid;
      source_set[index]   = i_source[index].set;
      source_way[index]   = i_source[index].way;
    end
  end

  ahn_sf_s3_match u_match (
      .i_set            (i_op.set),
      .i_source_valid   (source_valid),
      .i_source_set     (source_set),
      .i_source_way     (source_way),
      .i_poison         (i_poison),
      .i_s4_double_valid(i_s4_double_valid),
      .i_s4_set         (i_s4_set),
      .i_s4_double_way  (i_s4_double_way),
      .o_select         (source_select),
      .o_bypassed       (way_bypassed),
      .o_poisoned       (way_poisoned)
  );

  // Newest write of each way, else the macro data
  always_comb begin
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      way_entry[way] = way_bypassed[way] ? '0 : i_ram_entry[way];
      way_count[way] = way_bypassed[way] ? '0 : i_ram_count[way];
      for (int unsigned index = 0; index < SF_SOURCES; index++) begin
        way_entry[way] |= i_source[index].entry & {$bits(sf_entry_t) {source_select[way][index]}};
        way_count[way] |= i_source[index].count & {SF_COUNT_W{source_select[way][index]}};
      end
      way_tag[way] = way_entry[way].tag;
      way_single[way] = i_single[way] && !way_bypassed[way];
      way_double[way] = i_double[way] && !way_bypassed[way];
    end
  end

  ahn_sf_s3_compare u_compare (
      .i_line           (i_op.req.line),
      .i_way_tag        (way_tag),
      .i_binv_slots     (i_binv_slots),
      .i_s4_victim_valid(i_s4_victim_valid),
      .i_s4_victim_slot (i_s4_victim_slot),
      .i_s4_victim_line (i_s4_victim_line),
      .o_tag_match      (way_tag_match),
      .o_wait           (o_wait)
  );

  always_comb begin
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      way_usable[way] = !way_poisoned[way] && !way_double[way];
      way_valid[way] = way_entry[way].state != SF_I;
      way_hit[way] = way_usable[way] && way_valid[way] && way_tag_match[way];
      way_corrected[way] = way_single[way] && !way_poisoned[way];
      way_new_double[way] = way_double[way] && !way_poisoned[way];
    end
  end

  // Hit way
  always_comb begin
    hit_way = '0;
    o_hit_entry = '0;
    o_hit_count = '0;
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      hit_way |= SF_WAY_W'(way) & {SF_WAY_W{way_hit[way]}};
      o_hit_entry |= way_entry[way] & {$bits(sf_entry_t) {way_hit[way]}};
      o_hit_count |= way_count[way] & {SF_COUNT_W{way_hit[way]}};
    end
  end

  assign o_hit = |way_hit;

  // Allocation way
  ahn_sf_victim u_victim (
      .i_eligible(way_usable),
      .i_valid   (way_valid),
      .i_count   (way_count),
      .i_pointer (i_pointer),
      .o_found   (alloc_found),
      .o_select  (alloc_select),
      .o_way     (alloc_way)
  );

  always_comb begin
    o_victim_entry = '0;
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      o_victim_entry |= way_entry[way] & {$bits(sf_entry_t) {alloc_select[way]}};
    end
  end

  assign alloc_taken = |(alloc_select & way_valid);

  // First new double error and first corrected way
  always_comb begin
    o_new_double_way = '0;
    o_corrected_way  = '0;
    for (int signed way = SF_WAYS - 1; way >= 0; way--) begin
      if (way_new_double[way]) begin
        o_new_double_way = SF_WAY_W'(way);
      end
      if (way_corrected[way]) begin
        o_corrected_way = SF_WAY_W'(way);
      end
    end
  end

  assign o_new_double = |way_new_double;
  assign o_corrected = |way_corrected;
  assign o_corrected_entry = way_entry[o_corrected_way];
  assign o_corrected_count = way_count[o_corrected_way];

  // Free back-invalidation slots, less the one the victim leaving S4 takes
  always_comb begin
    s4_slot_select = '0;
    if (i_s4_victim_valid) begin
      s4_slot_select[i_s4_victim_slot] = 1'b1;
    end
    free_slots = i_binv_free & ~s4_slot_select;
  end

  always_comb begin
    slot_found = |free_slots;
    o_slot_index = '0;
    for (int signed slot = NUM_BINV - 1; slot >= 0; slot--) begin
      if (free_slots[slot]) begin
        o_slot_index = BINV_W'(slot);
      end
    end
  end

  // Lookup outcome. An update that follows a broadcast lookup and misses
  // writes its holders into a new way, poisoned set or not, so that no copy
  // it reports is left unrecorded once software clears the poisoned way.
  assign set_poisoned = (|way_poisoned) || o_new_double;
  assign lookup_allocates = !o_hit && sf_lookup_allocates(i_op.req);
  assign record_allocates = i_op.req.upd_record && !o_hit && (i_op.req.upd_state != SF_I) && !i_overflow
      && alloc_found;
  assign o_allocate = (i_op.kind == SF_KIND_UPDATE) ? record_allocates : lookup_allocates;
  assign o_broadcast = i_overflow || (!o_hit && set_poisoned) || (o_allocate && !alloc_found);
  assign o_need_victim = o_allocate && alloc_taken && ((i_op.kind == SF_KIND_UPDATE) || !o_broadcast);
  assign o_park_slot = o_need_victim && !slot_found;

  assign o_retry = (i_op.kind == SF_KIND_UPDATE) && o_park_slot && !i_update_park_room;

  always_comb begin
    o_park = 1'b0;
    o_answer = 1'b0;
    o_write = 1'b0;
    o_write_way = hit_way;
    unique case (i_op.kind)
      SF_KIND_LOOKUP: begin
        o_park   = (|o_wait) || o_park_slot;
        o_answer = !o_park;
        if (o_hit) begin
          o_write = o_answer && !o_broadcast && sf_lookup_writes(i_op.req);
        end else begin
          o_write = o_answer && !o_broadcast && o_allocate;
          o_write_way = alloc_way;
        end
      end
      SF_KIND_UPDATE: begin
        o_park   = o_park_slot && i_update_park_room;
        o_answer = !o_park;
        o_write  = o_hit || (o_allocate && !o_park_slot);
        o_write_way = o_hit ? hit_way : alloc_way;
      end
      default: begin
        o_write = 1'b1;
        o_write_way = i_op.clear_way;
      end
    endcase
  end

  logic unused_op;
  assign unused_op = ^{i_op.replay, i_op.park_index, i_op.clear_index};

`ifndef SYNTHESIS
  a_one_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> $onehot0(way_hit));
  a_one_allocation_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ($onehot0(
      alloc_select
  ) && ((alloc_select != '0) == alloc_found)));
`endif

endmodule

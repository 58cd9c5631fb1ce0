// Snoop filter: 4,096 sets by 16 ways in two banks of single-port macros,
// each entry guarded by SECDED. S1 picks one operation and reads its bank, S2
// checks the 16 codewords, S3 merges newer writes, compares tags and the
// back-invalidation slots and picks a victim, and S4 answers and queues the
// write. Writes drain to a bank in cycles when S1 does not read it.
module ahn_sf
  import ahn_pkg::*;
  import ahn_sf_pkg::*;
#(
    // Fewer rows for the proofs
    parameter int unsigned ROWS = SF_ROWS
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_lookup_valid,
    input  sf_req_t                   i_lookup,
    output logic                      o_lookup_ready,
    input  logic                      i_update_valid,
    input  sf_req_t                   i_update,
    output logic                      o_update_ready,
    output logic                      o_rsp_valid,
    output sf_rsp_t                   o_rsp,
    output logic                      o_victim_valid,
    output victim_t                   o_victim,
    input  binv_slot_t [NUM_BINV-1:0] i_binv_slots,
    input  logic       [NUM_BINV-1:0] i_binv_free,
    input  logic       [NUM_BINV-1:0] i_binv_retire,
    output logic                      o_init_done,
    output sf_stat_t                  o_stat,
    input  sf_ctrl_t                  i_ctrl,
    output err_event_t                o_err
);

  function automatic logic set_bank(input sf_set_t set);
    set_bank = set[SF_BANK_BIT-SF_SET_LSB];
  endfunction

  function automatic sf_row_t set_row(input sf_set_t set);
    set_row = sf_row_t'(set >> 1);
  endfunction

  // Control state
  logic reinit_pending_r;
  logic array_init_done;
  logic accepting;
  sf_poison_t [SF_POISON_ENTRIES-1:0] poison;
  logic poison_overflow;
  sf_way_t pointer_r;

  // S1
  logic [SF_BANKS-1:0] bank_ok;
  logic clear_any;
  logic [SF_POISON_W-1:0] clear_index;
  sf_set_t clear_set;
  sf_way_t clear_way;
  logic clear_bank;
  logic clear_go;
  logic replay_go;
  logic update_go;
  logic lookup_go;
  logic park_room;
  logic [SF_PARK_W:0] park_free_count;
  logic [SF_PARK_W:0] new_lookups_in_flight;
  logic [SF_PARK_W:0] record_updates_in_flight;
  logic [SF_PARK_W:0] parkers_in_flight;
  logic update_park_room;
  logic replay_valid;
  sf_park_t replay_index;
  sf_req_t replay_req;
  sf_op_t s1_op;
  logic s1_valid;

  // Write queue and macros
  logic queue_full;
  logic queue_empty;
  logic queue_head_bank;
  logic queue_push;
  sf_write_t queue_push_write;
  sf_word_t queue_push_word;
  logic drain_valid;
  sf_write_t drain_write;
  sf_word_t drain_word;
  sf_write_t [SF_WRITE_QUEUE_DEPTH-1:0] queue_pending;
  sf_write_t [SF_DRAIN_VISIBLE-1:0] queue_drained;
  sf_word_t [SF_WAYS-1:0] rdata;
  logic start_init;

  // S2
  logic s2_valid_r;
  sf_op_t s2_op_r;
  sf_entry_t [SF_WAYS-1:0] s2_entry;
  sf_count_t [SF_WAYS-1:0] s2_count;
  logic [SF_WAYS-1:0] s2_single;
  logic [SF_WAYS-1:0] s2_double;
  sf_count_t s2_update_count;

  // S3
  logic s3_valid_r;
  sf_op_t s3_op_r;
  sf_entry_t [SF_WAYS-1:0] s3_ram_entry_r;
  sf_count_t [SF_WAYS-1:0] s3_ram_count_r;
  logic [SF_WAYS-1:0] s3_single_r;
  logic [SF_WAYS-1:0] s3_double_r;
  sf_count_t s3_update_count_r;
  sf_write_t [SF_SOURCES-1:0] source;
  logic s3_hit;
  sf_entry_t s3_hit_entry;
  sf_count_t s3_hit_count;
  logic s3_answer;
  logic s3_park;
  logic s3_park_slot;
  logic s3_retry;
  logic [NUM_BINV-1:0] wait_mask;
  logic s3_broadcast;
  logic s3_allocate;
  logic s3_need_victim;
  logic s3_write;
  sf_way_t s3_write_way;
  binv_t slot_index;
  sf_entry_t alloc_entry;
  logic new_double;
  sf_way_t new_double_way;
  logic corrected_any;
  sf_way_t corrected_way;
  sf_entry_t corrected_entry;
  sf_count_t corrected_count;
  logic overflow_now;

  // S4
  logic s4_valid_r;
  sf_op_t s4_op_r;
  logic s4_answer_r;
  logic s4_park_r;
  logic s4_retry_r;
  logic [NUM_BINV-1:0] s4_wait_r;
  logic s4_wait_any_r;
  logic s4_hit_r;
  sf_entry_t s4_old_r;
  sf_count_t s4_old_count_r;
  sf_count_t s4_update_count_r;
  logic s4_broadcast_r;
  logic s4_write_r;
  sf_way_t s4_write_way_r;
  logic s4_allocate_r;
  logic s4_victim_r;
  binv_t s4_victim_slot_r;
  line_t s4_victim_line_r;
  sf_entry_t s4_victim_entry_r;
  logic s4_new_double_r;
  sf_way_t s4_new_double_way_r;
  logic s4_corrected_r;
  logic s4_scrub_r;
  sf_way_t s4_scrub_way_r;
  sf_entry_t s4_scrub_entry_r;
  sf_count_t s4_scrub_count_r;
  sf_entry_t s4_new_entry;
  sf_count_t s4_new_count;
  logic s4_push;
  logic s4_scrub_keep;
  logic s4_victim_out;
  logic poison_insert;
  logic poison_full;

  // Scrub register
  logic scrub_valid_r;
  sf_write_t scrub_r;
  logic scrub_push;
  logic scrub_cancel;

  // S1: pick one operation and read its bank

  // A full queue keeps S1 off the bank its head waits for
  always_comb begin
    for (int unsigned bank = 0; bank < SF_BANKS; bank++) begin
      bank_ok[bank] = !(queue_full && (queue_head_bank == 1'(bank)));
    end
  end

  assign accepting = array_init_done && !reinit_pending_r;

  assign clear_bank = set_bank(clear_set);

  // Lookups that may still park need a free park entry each
  always_comb begin
    new_lookups_in_flight = '0;
    if (s2_valid_r && (s2_op_r.kind == SF_KIND_LOOKUP) && !s2_op_r.replay) begin
      new_lookups_in_flight = new_lookups_in_flight + 1'b1;
    end
    if (s3_valid_r && (s3_op_r.kind == SF_KIND_LOOKUP) && !s3_op_r.replay) begin
      new_lookups_in_flight = new_lookups_in_flight + 1'b1;
    end
    if (s4_valid_r && (s4_op_r.kind == SF_KIND_LOOKUP) && !s4_op_r.replay) begin
      new_lookups_in_flight = new_lookups_in_flight + 1'b1;
    end
  end

  // Updates that follow a broadcast lookup may park too. They are taken
  // without a room check, because holding the update port could stall the
  // heads that back-invalidation slots wait on, and one finding no room is
  // answered retry in S3 instead.
  always_comb begin
    record_updates_in_flight = '0;
    if (s2_valid_r && (s2_op_r.kind == SF_KIND_UPDATE) && s2_op_r.req.upd_record && !s2_op_r.replay) begin
      record_updates_in_flight = record_updates_in_flight + 1'b1;
    end
    if (s3_valid_r && (s3_op_r.kind == SF_KIND_UPDATE) && s3_op_r.req.upd_record && !s3_op_r.replay) begin
      record_updates_in_flight = record_updates_in_flight + 1'b1;
    end
    if (s4_valid_r && (s4_op_r.kind == SF_KIND_UPDATE) && s4_op_r.req.upd_record && !s4_op_r.replay) begin
      record_updates_in_flight = record_updates_in_flight + 1'b1;
    end
  end

  assign parkers_in_flight = new_lookups_in_flight + record_updates_in_flight;
  assign park_room = park_free_count > parkers_in_flight;
  assign update_park_room = s3_op_r.replay || (park_free_count >= parkers_in_flight);

  // Priority: poison clear, replay, tracker update, new lookup
  assign clear_go = accepting && clear_any && bank_ok[clear_bank];
  assign replay_go = accepting && !clear_go && replay_valid;
  assign o_update_ready = accepting && !clear_go && !replay_go && bank_ok[set_bank(
      line_set(i_update.line)
  )];
  assign update_go = o_update_ready && i_update_valid;
  assign o_lookup_ready = accepting && !clear_go && !replay_go && !update_go && park_room
      && bank_ok[set_bank(
      line_set(i_lookup.line)
  )];
  assign lookup_go = o_lookup_ready && i_lookup_valid;

  assign s1_valid = clear_go || replay_go || update_go || lookup_go;

  always_comb begin
    s1_op = '0;
    if (clear_go) begin
      s1_op.kind = SF_KIND_CLEAR;
      s1_op.set = clear_set;
      s1_op.clear_way = clear_way;
      s1_op.clear_index = clear_index;
    end else if (replay_go) begin
      s1_op.kind = (replay_req.op == SF_OP_UPDATE) ? SF_KIND_UPDATE : SF_KIND_LOOKUP;
      s1_op.replay = 1'b1;
      s1_op.park_index = replay_index;
      s1_op.req = replay_req;
      s1_op.set = line_set(replay_req.line);
    end else if (update_go) begin
      s1_op.kind = SF_KIND_UPDATE;
      s1_op.req  = i_update;
      s1_op.set  = line_set(i_update.line);
    end else begin
      s1_op.kind = SF_KIND_LOOKUP;
      s1_op.req  = i_lookup;
      s1_op.set  = line_set(i_lookup.line);
    end
  end

  ahn_sf_park u_park (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_park_valid   (s4_valid_r && s4_park_r),
      .i_park_replay  (s4_op_r.replay),
      .i_park_index   (s4_op_r.park_index),
      .i_park_req     (s4_op_r.req),
      .i_park_wait    (s4_wait_r),
      .i_park_wait_any(s4_wait_any_r),
      .i_done_valid   (s4_valid_r && s4_answer_r && s4_op_r.replay),
      .i_done_index   (s4_op_r.park_index),
      .i_retire       (i_binv_retire),
      .i_bank_ok      (bank_ok),
      .i_replay_take  (replay_go),
      .o_replay_valid (replay_valid),
      .o_replay_index (replay_index),
      .o_replay_req   (replay_req),
      .o_free_count   (park_free_count)
  );

  ahn_sf_array #(
      .ROWS(ROWS)
  ) u_array (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_reinit     (start_init),
      .o_init_done  (array_init_done),
      .i_read_valid (s1_valid),
      .i_read_bank  (set_bank(s1_op.set)),
      .i_read_row   (set_row(s1_op.set)),
      .i_write_valid(drain_valid),
      .i_write_bank (set_bank(drain_write.set)),
      .i_write_row  (set_row(drain_write.set)),
      .i_write_way  (drain_write.way),
      .i_write_word (drain_word),
      .o_rdata      (rdata)
  );

  ahn_sf_wq u_wq (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (start_init),
      .i_hold       (!array_init_done),
      .i_push       (queue_push),
      .i_push_write (queue_push_write),
      .i_push_word  (queue_push_word),
      .i_read_valid (s1_valid),
      .i_read_bank  (set_bank(s1_op.set)),
      .o_drain_valid(drain_valid),
      .o_drain_write(drain_write),
      .o_drain_word (drain_word),
      .o_full       (queue_full),
      .o_empty      (queue_empty),
      .o_head_bank  (queue_head_bank),
      .o_pending    (queue_pending),
      .o_drained    (queue_drained)
  );

  // S2: check every codeword, count sharers from the raw bits

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid) begin
      s2_op_r <= s1_op;
    end
  end

  for (genvar way = 0; way < SF_WAYS; way++) begin : g_decode
    ahn_sf_ecc_dec u_dec (
        .i_word  (rdata[way]),
        .o_entry (s2_entry[way]),
        .o_count (s2_count[way]),
        .o_single(s2_single[way]),
        .o_double(s2_double[way])
    );
  end

  always_comb begin
    s2_update_count = '0;
    for (int unsigned requester = 0; requester < NUM_RN; requester++) begin
      s2_update_count = s2_update_count + SF_COUNT_W'(s2_op_r.req.upd_presence[requester]);
    end
  end

  // S3: newest view of the set, tag compare, slots and victim

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_op_r <= s2_op_r;
      s3_ram_entry_r <= s2_entry;
      s3_ram_count_r <= s2_count;
      s3_single_r <= s2_single;
      s3_double_r <= s2_double;
      s3_update_count_r <= s2_update_count;
    end
  end

  // Bypass sources
  always_comb begin
    source[0] = '0;
    source[0].valid = s4_push;
    source[0].set = s4_op_r.set;
    source[0].way = s4_write_way_r;
    source[0].entry = s4_new_entry;
    source[0].count = s4_new_count;

    source[1] = '0;
    source[1].valid = s4_scrub_keep;
    source[1].set = s4_op_r.set;
    source[1].way = s4_scrub_way_r;
    source[1].entry = s4_scrub_entry_r;
    source[1].count = s4_scrub_count_r;

    for (int unsigned index = 0; index < SF_WRITE_QUEUE_DEPTH; index++) begin
      source[2+index] = queue_pending[SF_WRITE_QUEUE_DEPTH-1-index];
    end

    source[2+SF_WRITE_QUEUE_DEPTH] = scrub_r;
    source[2+SF_WRITE_QUEUE_DEPTH].valid = scrub_valid_r;

    for (int unsigned index = 0; index < SF_DRAIN_VISIBLE; index++) begin
      source[3+SF_WRITE_QUEUE_DEPTH+index] = queue_drained[index];
    end
  end

  assign overflow_now = poison_overflow || (s4_valid_r && s4_new_double_r && poison_full);

  ahn_sf_s3 u_s3 (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_valid           (s3_valid_r),
      .i_op              (s3_op_r),
      .i_ram_entry       (s3_ram_entry_r),
      .i_ram_count       (s3_ram_count_r),
      .i_single          (s3_single_r),
      .i_double          (s3_double_r),
      .i_source          (source),
      .i_poison          (poison),
      .i_s4_double_valid (s4_valid_r && s4_new_double_r),
      .i_s4_set          (s4_op_r.set),
      .i_s4_double_way   (s4_new_double_way_r),
      .i_overflow        (overflow_now),
      .i_update_park_room(update_park_room),
      .i_pointer         (pointer_r),
      .i_binv_slots      (i_binv_slots),
      .i_binv_free       (i_binv_free),
      .i_s4_victim_valid (s4_victim_out),
      .i_s4_victim_slot  (s4_victim_slot_r),
      .i_s4_victim_line  (s4_victim_line_r),
      .o_hit             (s3_hit),
      .o_hit_entry       (s3_hit_entry),
      .o_hit_count       (s3_hit_count),
      .o_answer          (s3_answer),
      .o_park            (s3_park),
      .o_park_slot       (s3_park_slot),
      .o_retry           (s3_retry),
      .o_wait            (wait_mask),
      .o_broadcast       (s3_broadcast),
      .o_allocate        (s3_allocate),
      .o_need_victim     (s3_need_victim),
      .o_write           (s3_write),
      .o_write_way       (s3_write_way),
      .o_slot_index      (slot_index),
      .o_victim_entry    (alloc_entry),
      .o_new_double      (new_double),
      .o_new_double_way  (new_double_way),
      .o_corrected       (corrected_any),
      .o_corrected_way   (corrected_way),
      .o_corrected_entry (corrected_entry),
      .o_corrected_count (corrected_count)
  );

  // S4: answer, new entry, queue the write

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_valid_r) begin
      s4_op_r <= s3_op_r;
      s4_answer_r <= s3_answer;
      s4_park_r <= s3_park;
      s4_retry_r <= s3_retry;
      s4_wait_r <= wait_mask & ~i_binv_retire & {NUM_BINV{s3_op_r.kind == SF_KIND_LOOKUP}};
      s4_wait_any_r <= s3_park_slot && !(|i_binv_retire);
      s4_hit_r <= s3_hit;
      s4_old_r <= s3_hit ? s3_hit_entry : '0;
      s4_old_count_r <= s3_hit ? s3_hit_count : '0;
      s4_update_count_r <= s3_update_count_r;
      s4_broadcast_r <= s3_broadcast && (s3_op_r.kind == SF_KIND_LOOKUP);
      s4_write_r <= s3_write;
      s4_write_way_r <= s3_write_way;
      s4_allocate_r <= s3_write && s3_allocate && (s3_op_r.kind != SF_KIND_CLEAR);
      s4_victim_r <= s3_answer && s3_need_victim && !s3_park_slot && (s3_op_r.kind != SF_KIND_CLEAR);
      s4_victim_slot_r <= slot_index;
      s4_victim_line_r <= {alloc_entry.tag, s3_op_r.set, line_slice(s3_op_r.req.line)};
      s4_victim_entry_r <= alloc_entry;
      s4_new_double_r <= new_double;
      s4_new_double_way_r <= new_double_way;
      s4_corrected_r <= corrected_any;
      s4_scrub_r <= corrected_any && !(s3_write && (s3_write_way == corrected_way));
      s4_scrub_way_r <= corrected_way;
      s4_scrub_entry_r <= corrected_entry;
      s4_scrub_count_r <= corrected_count;
    end
  end

  ahn_sf_next u_next (
      .i_kind        (s4_op_r.kind),
      .i_req         (s4_op_r.req),
      .i_hit         (s4_hit_r),
      .i_old         (s4_old_r),
      .i_old_count   (s4_old_count_r),
      .i_update_count(s4_update_count_r),
      .o_entry       (s4_new_entry),
      .o_count       (s4_new_count)
  );

  assign s4_push = s4_valid_r && s4_write_r;
  assign s4_victim_out = s4_valid_r && s4_victim_r;
  assign s4_scrub_keep = s4_valid_r && s4_scrub_r && !scrub_valid_r;

  // The scrub register writes back a corrected word when S4 leaves a gap
  assign scrub_push = scrub_valid_r && !s4_push && !queue_full;
  assign scrub_cancel = s4_push && scrub_valid_r && (scrub_r.set == s4_op_r.set)
      && (scrub_r.way == s4_write_way_r);

  always_comb begin
    queue_push = s4_push || scrub_push;
    if (s4_push) begin
      queue_push_write = source[0];
      queue_push_word  = sf_word_encode(s4_new_entry);
    end else begin
      queue_push_write = scrub_r;
      queue_push_word  = sf_word_encode(scrub_r.entry);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start_init) begin
      scrub_valid_r <= 1'b0;
    end else if (s4_scrub_keep) begin
      scrub_valid_r <= 1'b1;
    end else if (scrub_push || scrub_cancel) begin
      scrub_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s4_scrub_keep) begin
      scrub_r <= source[1];
    end
  end

  // Rotating tie pointer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pointer_r <= '0;
    end else if (s4_valid_r && s4_allocate_r) begin
      pointer_r <= s4_write_way_r + 1'b1;
    end
  end

  // Answer and victim
  always_comb begin
    o_rsp_valid = s4_valid_r && s4_answer_r && (s4_op_r.kind != SF_KIND_CLEAR);
    o_rsp.op = (s4_op_r.kind == SF_KIND_UPDATE) ? SF_OP_UPDATE : SF_OP_LOOKUP;
    o_rsp.id = s4_op_r.req.id;
    o_rsp.hit = s4_hit_r;
    o_rsp.state = s4_old_r.state;
    o_rsp.owner = s4_old_r.owner;
    o_rsp.presence = s4_old_r.presence;
    o_rsp.broadcast = s4_broadcast_r;
    o_rsp.dropped = (s4_op_r.kind == SF_KIND_UPDATE) && !s4_hit_r && !s4_allocate_r && !s4_retry_r;
    o_rsp.retry = s4_retry_r;
  end

  assign o_victim_valid = s4_victim_out;
  assign o_victim.slot = s4_victim_slot_r;
  assign o_victim.line = s4_victim_line_r;
  assign o_victim.state = s4_victim_entry_r.state;
  assign o_victim.owner = s4_victim_entry_r.owner;
  assign o_victim.presence = s4_victim_entry_r.presence;

  // Poisoned ways, errors and statistics

  assign poison_insert = s4_valid_r && s4_new_double_r;

  ahn_sf_poison u_poison (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_flush              (start_init),
      .i_insert             (poison_insert),
      .i_insert_set         (s4_op_r.set),
      .i_insert_way         (s4_new_double_way_r),
      .i_remove             (s4_valid_r && (s4_op_r.kind == SF_KIND_CLEAR)),
      .i_remove_index       (s4_op_r.clear_index),
      .i_clear_request      (i_ctrl.poison_clear),
      .i_clear_request_index(i_ctrl.poison_clear_index),
      .i_clear_take         (clear_go),
      .o_poison             (poison),
      .o_full               (poison_full),
      .o_overflow           (poison_overflow),
      .o_clear_valid        (clear_any),
      .o_clear_index        (clear_index),
      .o_clear_set          (clear_set),
      .o_clear_way          (clear_way)
  );

  // Reinitialization once the pipeline and queue are empty
  assign start_init = reinit_pending_r && !s2_valid_r && !s3_valid_r && !s4_valid_r && queue_empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reinit_pending_r <= 1'b0;
    end else if (i_ctrl.reinit) begin
      reinit_pending_r <= 1'b1;
    end else if (start_init) begin
      reinit_pending_r <= 1'b0;
    end
  end

  assign o_init_done = array_init_done && !reinit_pending_r;

  always_comb begin
    o_err = '0;
    o_err.valid = poison_insert;
    o_err.code = poison_full ? ERR_SF_POISON_FULL : ERR_SF_UNCORRECTABLE;
    // A poison clear carries no line, so only its set and the way are logged for it
    o_err.addr[PA_W-1:LINE_OFFSET_W] = s4_op_r.req.line;
    o_err.addr[SF_SET_LSB+:SF_SET_W] = s4_op_r.set;
    o_err.addr[SF_WAY_W-1:0] = s4_new_double_way_r;
    o_err.txn_id = TXN_W'(s4_op_r.req.id);
  end

  always_comb begin
    o_stat.init_done = o_init_done;
    o_stat.corrected = s4_valid_r && s4_corrected_r;
    o_stat.uncorrectable = poison_insert;
    o_stat.poison = poison;
    o_stat.poison_overflow = poison_overflow;
  end

  logic unused_fields;
  assign unused_fields = ^{drain_write.valid, drain_write.entry, drain_write.count, s4_op_r.clear_way,
                           s4_victim_entry_r.tag};

  // Assertions

`ifndef SYNTHESIS
  a_one_operation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {clear_go, replay_go, update_go, lookup_go}
  ));
  a_victim_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_victim_valid |-> i_binv_free[o_victim.slot]);
  a_victim_with_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_victim_valid |-> (o_rsp_valid && s4_push));
  a_park_or_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s4_valid_r && (s4_op_r.kind != SF_KIND_CLEAR)) |-> (s4_park_r != s4_answer_r));
  a_retry_only_marked_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s4_valid_r && s4_retry_r) |->
      ((s4_op_r.kind == SF_KIND_UPDATE) && s4_op_r.req.upd_record && !s4_op_r.replay && !s4_write_r));
  a_parked_update_marked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s4_valid_r && s4_park_r && (s4_op_r.kind == SF_KIND_UPDATE)) |-> s4_op_r.req.upd_record);
  a_no_push_to_full_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (queue_push && queue_full) |-> drain_valid);
  a_no_ops_during_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !array_init_done |-> !s1_valid);

  // Shadow of what every way holds, updated where writes are queued. An
  // allocation must find its way free or holding the victim it reports, so a
  // bypass that misses a write in flight is caught here.
  logic [SF_TAG_W:0] shadow[SF_SETS][SF_WAYS];
  logic shadow_way_valid;
  sf_tag_t shadow_way_tag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start_init) begin
      for (int unsigned set = 0; set < SF_SETS; set++) begin
        for (int unsigned way = 0; way < SF_WAYS; way++) begin
          shadow[set][way] <= '0;
        end
      end
    end else if (queue_push) begin
      shadow[queue_push_write.set][queue_push_write.way] <= {
        queue_push_write.entry.state != SF_I, queue_push_write.entry.tag
      };
    end
  end

  assign {shadow_way_valid, shadow_way_tag} = shadow[s4_op_r.set][s4_write_way_r];

  a_allocation_takes_free_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s4_push && s4_allocate_r && !s4_victim_r) |-> !shadow_way_valid);
  a_allocation_evicts_reported_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s4_push && s4_allocate_r && s4_victim_r) |->
      (shadow_way_valid && (shadow_way_tag == s4_victim_entry_r.tag)));
  a_hit_write_keeps_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s4_push && s4_hit_r && (s4_op_r.kind != SF_KIND_CLEAR)) |->
      (shadow_way_valid && (shadow_way_tag == line_tag(
      s4_op_r.req.line
  ))));

  // Last write to every way, taken where S4 queues it. S3 must see it
  // whether it is still in S4, in the queue or in the macro. A way read
  // with an uncorrectable error is left out, because its view is the
  // damaged word.
  sf_entry_t last_write[SF_SETS][SF_WAYS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start_init) begin
      for (int unsigned set = 0; set < SF_SETS; set++) begin
        for (int unsigned way = 0; way < SF_WAYS; way++) begin
          last_write[set][way] <= '0;
        end
      end
    end else if (s4_push) begin
      last_write[s4_op_r.set][s4_write_way_r] <= s4_new_entry;
    end
  end

  for (genvar way = 0; way < SF_WAYS; way++) begin : g_bypass_check
    logic s4_same;
    sf_entry_t s3_last_write  /*verilator public_flat_rd*/;

    assign s4_same = s4_push && (s4_op_r.set == s3_op_r.set) && (s4_write_way_r == SF_WAY_W'(way));

    // The assertion names this one word instead of the array. Verilator keeps
    // a sampled copy of every variable that an assertion reads, and copying
    // all of last_write at every time step took a sixth of a top-level run.
    // The public attribute stops Verilator from folding the word back into the
    // assertion, which would bring the whole array back.
    assign s3_last_write = last_write[s3_op_r.set][way];

    a_sees_last_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (s3_valid_r && !u_s3.way_double[way]) |->
        (u_s3.way_entry[way] == (s4_same ? s4_new_entry : s3_last_write)));
  end
`endif

endmodule

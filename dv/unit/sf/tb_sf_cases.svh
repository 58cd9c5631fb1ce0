// Test cases of the snoop filter unit testbench, included in tb_sf

// Every word of every macro starts as random data, then reset and init
task automatic case_init_random();
  int unknown = 0;
  case_name = "sf_init_random";
  hook_run(HOOK_SCRAMBLE, 0);
  // Count words that would not decode cleanly before initialization
  for (int row = 0; row < 64; row++) begin
    logic [68:0] data;
    hook_run(HOOK_PEEK, row);
    for (int way = 0; way < SF_WAYS; way++) begin
      if (sf_code::decode({hook_word[0][way][1], hook_word[0][way][0]}, data) != 0) unknown++;
    end
  end
  check(unknown > 0, "macro contents were not random before initialization");
  do_reset(5);
  check_init("power-up initialization");
  finish_case();
endtask

// An unparked lookup and an update answer three cycles after acceptance
task automatic case_latency();
  int id;
  sf_rsp_t result;
  case_name = "sf_latency";
  wait_idle();
  id = send_lookup(REQ_READ_SHARED, 3, make_line(100, 1));
  wait_answer(id);
  check(answer_cycle[id] - accept_cycle[id] == 3, $sformatf(
        "lookup answered %0d cycles after acceptance", answer_cycle[id] - accept_cycle[id]));
  release_id(id, make_line(100, 1));
  wait_idle();
  id = take_id();
  line_busy[make_line(100, 1)] = 1;
  send_update(id, make_line(100, 1), SF_S, 0, 32'h0000_0009);
  wait_answer(id);
  check(answer_cycle[id] - accept_cycle[id] == 3, $sformatf(
        "update answered %0d cycles after acceptance", answer_cycle[id] - accept_cycle[id]));
  release_id(id, make_line(100, 1));
  lookup_now(REQ_READ_NO_SNP, 0, make_line(100, 1), result);
  check(result.hit && result.state == SF_S && result.presence == 32'h9, "update not written");
  finish_case();
endtask

// Every lookup opcode against every kind of old entry
task automatic case_lookup_write_table();
  req_op_e opcodes[$];
  start_t starts[$];
  sf_rsp_t result;
  int requester = 6;
  int other = 11;
  int third = 20;
  int tag = 1000;
  case_name = "sf_lookup_write_table";
  opcodes = '{
      REQ_READ_NO_SNP,
      REQ_READ_ONCE,
      REQ_READ_CLEAN,
      REQ_READ_NOT_SHARED_DIRTY,
      REQ_READ_SHARED,
      REQ_READ_UNIQUE,
      REQ_CLEAN_UNIQUE,
      REQ_MAKE_UNIQUE,
      REQ_EVICT,
      REQ_CLEAN_SHARED,
      REQ_CLEAN_INVALID,
      REQ_MAKE_INVALID,
      REQ_WRITE_BACK_FULL,
      REQ_WRITE_BACK_PTL,
      REQ_WRITE_CLEAN_FULL,
      REQ_WRITE_NO_SNP_FULL,
      REQ_WRITE_NO_SNP_PTL,
      REQ_WRITE_UNIQUE_FULL,
      REQ_WRITE_UNIQUE_PTL,
      REQ_ATOMIC_STORE_ADD,
      REQ_ATOMIC_LOAD_ADD,
      REQ_ATOMIC_SWAP,
      REQ_ATOMIC_COMPARE,
      REQ_STASH_ONCE_UNIQUE,
      REQ_STASH_ONCE_SHARED,
      REQ_WRITE_UNIQUE_FULL_STASH
  };
  starts = '{
      '{SF_I, 0, 0},
      '{SF_S, 0, 1 << requester},
      '{SF_S, 0, (1 << requester) | (1 << other)},
      '{SF_S, 0, (1 << other) | (1 << third)},
      '{SF_O, other, (1 << other) | (1 << requester)},
      '{SF_O, other, 1 << other},
      '{SF_O, other, (1 << other) | (1 << third)},
      '{SF_O, requester, (1 << requester) | (1 << other)},
      '{SF_U, other, 1 << other},
      '{SF_U, other, (1 << other) | (1 << third)},
      '{SF_U, requester, 1 << requester},
      '{SF_U, requester, (1 << requester) | (1 << other)},
      '{SF_S, 0, 0}
  };
  foreach (opcodes[op]) begin
    foreach (starts[start]) begin
      line_t line = make_line(200 + (tag % 64) * 2, tag);
      tag++;
      if (starts[start].state != SF_I) begin
        lookup_now(REQ_READ_SHARED, third, line, result);
        update_now(line, starts[start].state, starts[start].owner, starts[start].presence, result);
      end
      lookup_now(opcodes[op], requester, line, result);
      lookup_now(REQ_READ_NO_SNP, requester, line, result);
      update_now(line, SF_I, 0, 0, result);
    end
  end
  finish_case();
endtask

// Updates hit, miss, and free a way with state I
task automatic case_update();
  sf_rsp_t result;
  int set = 301;
  case_name = "sf_update";
  update_now(make_line(set, 7), SF_U, 3, 32'h8, result);
  check(result.dropped, "update of an absent line not dropped");
  fill_set(set, 10, SF_WAYS);
  update_now(make_line(set, 15), SF_I, 0, 0, result);
  check(!result.dropped && result.hit, "update of a present line dropped");
  // The freed way takes the next line without a victim
  begin
    int victims_before = victims_seen;
    lookup_now(REQ_READ_UNIQUE, 9, make_line(set, 40), result);
    check(victims_seen == victims_before, "allocation after an update to I evicted a line");
  end
  update_now(make_line(set, 40), SF_O, 9, 32'h0000_0600, result);
  lookup_now(REQ_READ_NO_SNP, 0, make_line(set, 40), result);
  finish_case();
endtask

// An owner that gives up its copy leaves the others in S, whether the entry
// was O or U. Each line is built by lookups alone: Q reads it and takes U,
// then R1 reads it and the entry becomes O, owner Q, {Q, R1}.
task automatic case_owner_leaves();
  sf_rsp_t result;
  line_t line;
  int owner = 4;
  int sharer = 17;
  int reader = 25;
  rn_mask_t both;
  req_op_e leaves[3];
  case_name = "sf_owner_leaves";
  both = rn_mask_t'((1 << owner) | (1 << sharer));
  leaves = '{REQ_EVICT, REQ_WRITE_BACK_FULL, REQ_WRITE_BACK_PTL};

  foreach (leaves[index]) begin
    // O, owner Q, {Q, R1}, then Q leaves
    line = make_line(520 + index, 3000 + index);
    lookup_now(REQ_READ_SHARED, owner, line, result);
    lookup_now(REQ_READ_CLEAN, sharer, line, result);
    check(result.hit && result.state == SF_U && result.owner == rn_t'(owner),
          "owner's read did not leave U");
    lookup_now(leaves[index], owner, line, result);
    check(result.hit && result.state == SF_O && result.owner == rn_t'(owner) &&
          result.presence == both, "second read did not leave O, owner Q, {Q, R1}");
    lookup_now(REQ_READ_SHARED, reader, line, result);
    check(result.hit && result.state == SF_S && result.presence == rn_mask_t'(1 << sharer),
          $sformatf("%s by the owner of O left state %s owner %0d presence %h", leaves[index].name(),
                    result.state.name(), result.owner, result.presence));

    // U, owner Q, {Q, R1}, then Q leaves
    line = make_line(530 + index, 3100 + index);
    lookup_now(REQ_READ_SHARED, sharer, line, result);
    lookup_now(REQ_READ_UNIQUE, owner, line, result);
    lookup_now(leaves[index], owner, line, result);
    check(result.hit && result.state == SF_U && result.owner == rn_t'(owner) &&
          result.presence == both, "ReadUnique did not leave U, owner Q, {Q, R1}");
    lookup_now(REQ_READ_NO_SNP, reader, line, result);
    check(result.hit && result.state == SF_S && result.presence == rn_mask_t'(1 << sharer),
          $sformatf("%s by the owner of U left state %s owner %0d presence %h", leaves[index].name(),
                    result.state.name(), result.owner, result.presence));

    // A sharer that leaves O keeps the owner, and the owner leaving last frees the line
    line = make_line(540 + index, 3200 + index);
    lookup_now(REQ_READ_SHARED, owner, line, result);
    lookup_now(REQ_READ_CLEAN, sharer, line, result);
    lookup_now(leaves[index], sharer, line, result);
    lookup_now(REQ_READ_NO_SNP, reader, line, result);
    check(result.hit && result.state == SF_O && result.owner == rn_t'(owner) &&
          result.presence == rn_mask_t'(1 << owner),
          $sformatf("%s by a sharer of O left state %s owner %0d presence %h", leaves[index].name(),
                    result.state.name(), result.owner, result.presence));
    lookup_now(leaves[index], owner, line, result);
    lookup_now(REQ_READ_NO_SNP, reader, line, result);
    check(!result.hit && result.state == SF_I, "the last holder's copyback left an entry");
  end
  finish_case();
endtask

// Victim is a line with the fewest sharers
task automatic case_victim_choice();
  sf_rsp_t result;
  int set = 402;
  case_name   = "sf_victim_choice";
  auto_retire = 1;
  fill_set(set, 50, SF_WAYS);
  for (int round = 0; round < 40; round++) begin
    // Give every line a count; some rounds make ties at the minimum
    for (int index = 0; index < SF_WAYS; index++) begin
      int count;
      rn_mask_t presence = 0;
      line_t line;
      count = (round % 3 == 0) ? 1 + $urandom_range(0, 2) : 1 + $urandom_range(0, 20);
      for (int bit_index = 0; bit_index < count; bit_index++)
      presence[(bit_index*7+round)%NUM_RN] = 1'b1;
      line = '0;
      foreach (model.lines[set][way]) begin
        if (way == index) line = make_line(set, int'(model.lines[set][way].tag));
      end
      if (index < model.lines[set].size()) update_now(line, SF_S, 0, presence, result);
    end
    lookup_now(REQ_READ_CLEAN, round % NUM_RN, make_line(set, 5000 + round), result);
  end
  finish_case();
endtask

// Back-to-back allocations in one set under bank conflicts and a full queue
task automatic case_same_set_bank_conflict();
  int sets[$] = '{600, 602, 604};
  line_t lines[$];
  int next_tag = 7000;
  int id;
  case_name = "sf_same_set_bank_conflict";
  auto_retire = 1;
  retire_min = 2;
  retire_max = 12;
  auto_update = 1;
  update_percent = 40;
  for (int burst = 0; burst < 300; burst++) begin
    int length = $urandom_range(1, 6);
    for (int index = 0; index < length; index++) begin
      int set = sets[$urandom_range(0, sets.size()-1)];
      line_t line;
      // Mostly new lines, sometimes one the filter already holds
      if ($urandom_range(0, 3) == 0 && model.lines.exists(set) && model.lines[set].size() > 0) begin
        line = make_line(set,
                         int'(model.lines[set][$urandom_range(0, model.lines[set].size()-1)].tag));
      end else begin
        line = make_line(set, next_tag);
        next_tag++;
      end
      if (!line_busy.exists(line) && id_busy.size() < 60) begin
        id = send_lookup(
            $urandom_range(
                0, 1
            ) ? REQ_READ_SHARED : REQ_READ_UNIQUE,
            $urandom_range(
                0, NUM_RN - 1
            ),
            line
        );
      end
    end
    wait_cycles($urandom_range(0, 5));
  end
  wait_idle();
  auto_update = 0;
  foreach (sets[index]) begin
    if (model.lines.exists(sets[index])) begin
      foreach (model.lines[sets[index]][way])
      lines.push_back(make_line(sets[index], int'(model.lines[sets[index]][way].tag)));
    end
  end
  verify_lines(lines);
  check(drained_bypass_cycles > 0, "no lookup took a just-drained write from the bypass");
  check(queue_full_cycles > 0, "the write queue never filled");
  retire_min = 4;
  retire_max = 40;
  finish_case();
endtask

// Lookups of a line in a slot park and replay after the retire
task automatic case_binv_park_replay();
  sf_rsp_t result;
  int set = 800;
  int id;
  int ids[$];
  int holder;
  line_t victim_line;
  line_t waiting[$];
  bit below[$];
  int expected[$];
  case_name   = "sf_binv_park_replay";

  // A victim held in its slot, and a lookup of that line parks
  auto_retire = 0;
  fill_set(set, 100, SF_WAYS);
  begin
    int victims_before = victims_seen;
    lookup_now(REQ_READ_SHARED, 1, make_line(set, 200), result);
    check(victims_seen == victims_before + 1, "full set allocated without a victim");
  end
  holder = -1;
  for (int slot = 0; slot < NUM_BINV; slot++) if (slot_busy[slot]) holder = slot;
  victim_line = slot_line[holder];
  id = send_lookup(REQ_READ_SHARED, 2, victim_line);
  wait_cycles(60);
  check(!answer.exists(id), "lookup of a line in a slot was answered");
  slot_retire_at[holder] = cycle;
  wait_answer(id);
  check(!answer[id].hit, "replayed lookup of the evicted line hit");
  release_id(id, victim_line);
  retire_all_slots();
  wait_idle();

  // A lookup right behind the one that evicts its line sees the victim leave S4
  for (int gap = 0; gap < 4; gap++) begin
    line_t low_line;
    int miss_id;
    // One line with a single sharer, the rest with three
    foreach (model.lines[set][way]) begin
      line_t line = make_line(set, int'(model.lines[set][way].tag));
      update_now(line, SF_S, 0, (way == 3) ? 32'h1 : 32'h7, result);
      if (way == 3) low_line = line;
    end
    miss_id = send_lookup(REQ_READ_SHARED, 4, make_line(set, 300 + gap));
    wait_cycles(gap);
    id = send_lookup(REQ_READ_SHARED, 5, low_line);
    wait_answer(miss_id);
    release_id(miss_id, make_line(set, 300 + gap));
    wait_cycles(40);
    check(!answer.exists(id), $sformatf("lookup %0d cycles behind its eviction was answered", gap));
    retire_all_slots();
    wait_answer(id);
    release_id(id, low_line);
    wait_idle();
    retire_all_slots();
  end

  // No free slot: misses park and replay below-minimum first, then oldest
  for (int index = 0; index < NUM_BINV; index++) begin
    lookup_now(REQ_READ_SHARED, 6, make_line(set, 400 + index), result);
  end
  check(binv_free == '0, "slots not all busy");
  below = '{0, 1, 0, 1, 1, 0};
  foreach (below[index]) begin
    waiting.push_back(make_line(set, 500 + index));
    ids.push_back(send_lookup(REQ_READ_SHARED, 7, waiting[index], below[index]));
    wait_cycles(2);
  end
  wait_cycles(40);
  foreach (ids[index]) check(!answer.exists(ids[index]), "lookup answered with no free slot");
  foreach (below[index]) if (below[index]) expected.push_back(ids[index]);
  foreach (below[index]) if (!below[index]) expected.push_back(ids[index]);
  answer_order.delete();
  for (int round = 0; round < ids.size(); round++) begin
    int oldest = -1;
    for (int slot = 0; slot < NUM_BINV; slot++) if (slot_busy[slot] && oldest < 0) oldest = slot;
    slot_retire_at[oldest] = cycle;
    wait_cycles(30);
    check(answer_order.size() == round + 1, $sformatf(
          "%0d answers after %0d retires", answer_order.size(), round + 1));
    check(answer_order[round] == expected[round], $sformatf(
          "replay %0d answered ID %0d, expected %0d", round, answer_order[round], expected[round]));
  end
  foreach (ids[index]) release_id(ids[index], waiting[index]);
  auto_retire = 1;
  finish_case();
endtask

// Single-bit errors are corrected, counted and written back
task automatic case_ecc_single();
  sf_rsp_t result;
  int set = 900;
  int positions[$] = '{0, 17, 31, 33, 36, 40, 68, 69, 72, 75, 76};
  logic [77:0] words[SF_WAYS];
  logic [68:0] data;
  case_name = "sf_ecc_single";
  fill_set(set, 30, 6);
  foreach (positions[index]) begin
    line_t line = make_line(set, 30 + index % 6);
    line_t other = make_line(set, 30 + (index + 1) % 6);
    int way;
    wait_idle();
    find_way((index % 2 == 0) ? line : other, way);
    check(way >= 0, "line not found in the macros");
    flip_bit(set, way, positions[index]);
    model.plant_single(set);
    lookup_now(REQ_READ_NO_SNP, 2, line, result);
    wait_idle();
    peek_set(set, words);
    check(sf_code::decode(words[way], data) == 0, $sformatf(
          "way %0d still holds an error after bit %0d was corrected", way, positions[index]));
  end
  finish_case();
endtask

// A double error on a way that held a dirty line poisons it; misses broadcast
task automatic case_ecc_poison_dirty();
  sf_rsp_t result;
  int set = 1002;
  int way;
  line_t dirty_line = make_line(set, 77);
  line_t kept_line = make_line(set, 78);
  case_name = "sf_ecc_poison_dirty";
  lookup_now(REQ_READ_UNIQUE, 7, dirty_line, result);
  lookup_now(REQ_READ_SHARED, 8, kept_line, result);
  wait_idle();
  find_way(dirty_line, way);
  check(way >= 0, "dirty line not found");
  flip_bit(set, way, 3);
  flip_bit(set, way, 50);
  model.plant_double(set, way, line_tag(dirty_line), 1);
  lookup_now(REQ_READ_SHARED, 3, dirty_line, result);
  check(result.broadcast && !result.hit, "lookup of the lost dirty line not broadcast");
  check(
      stat.poison[0].valid && stat.poison[0].set == sf_set_t'(set) && stat.poison[0].way == sf_way_t'(way),
      "poisoned way not in the table");
  lookup_now(REQ_READ_UNIQUE, 4, make_line(set, 79), result);
  check(result.broadcast, "miss in a poisoned set not broadcast");
  lookup_now(REQ_READ_SHARED, 9, kept_line, result);
  check(result.hit && !result.broadcast, "hit in a poisoned set changed");
  for (int index = 0; index < 20; index++) begin
    lookup_now(REQ_READ_CLEAN, index, make_line(set, 90 + index), result);
  end
  finish_case();
endtask

// Clearing the poisoned way writes Invalid and frees the table entry
task automatic case_poison_clear();
  sf_rsp_t result;
  int set = 1002;
  int way;
  logic [77:0] words[SF_WAYS];
  logic [68:0] data;
  longint start;
  case_name = "sf_poison_clear";
  check(stat.poison[0].valid, "no poisoned way to clear");
  way = int'(stat.poison[0].way);
  @(posedge clk);
  #2;
  ctrl.poison_clear = 1'b1;
  ctrl.poison_clear_index = 2'd0;
  start = cycle;
  while (stat.poison[0].valid) begin
    @(negedge clk);
    if (cycle - start > 100) fail("poison entry not cleared");
  end
  model.clear_way(set);
  wait_idle();
  peek_set(set, words);
  check(sf_code::decode(words[way], data) == 0 && data == '0,
        "cleared way does not hold an encoded Invalid entry");
  lookup_now(REQ_READ_SHARED, 5, make_line(set, 150), result);
  check(!result.broadcast, "miss after the clear still broadcast");
  lookup_now(REQ_READ_NO_SNP, 5, make_line(set, 150), result);
  check(result.hit, "miss after the clear did not allocate");
  finish_case();
endtask

// Five poisoned ways overflow the table, every lookup broadcasts, reinit clears
task automatic case_poison_overflow();
  sf_rsp_t result;
  line_t   held = make_line(1201, 5);
  case_name = "sf_poison_overflow";
  lookup_now(REQ_READ_SHARED, 1, held, result);
  for (int index = 0; index < POISON_ENTRIES + 1; index++) begin
    int set = 1100 + 2 * index;
    int way;
    wait_idle();
    find_free_way(set, way);
    flip_bit(set, way, 10);
    flip_bit(set, way, 60);
    model.plant_double(set, way, 0, 0);
    lookup_now(REQ_READ_NO_SNP, 1, make_line(set, 1), result);
  end
  check(stat.poison_overflow, "overflow flag not set");
  lookup_now(REQ_READ_SHARED, 2, held, result);
  check(result.broadcast && result.hit, "hit during overflow not broadcast");
  lookup_now(REQ_READ_SHARED, 2, make_line(1301, 9), result);
  check(result.broadcast, "miss during overflow not broadcast");
  finish_case();
endtask

// Reinitialization through the control register clears the array and the table
task automatic case_reinit();
  sf_rsp_t result;
  line_t   held = make_line(1201, 5);
  case_name = "sf_reinit";
  @(posedge clk);
  #2;
  ctrl.reinit = 1'b1;
  wait_cycles(2);
  check(!init_done, "init done still high after reinit");
  model.reset();
  check_init("reinitialization");
  check(!stat.poison_overflow && stat.poison == '0, "poison table not cleared by reinit");
  lookup_now(REQ_READ_SHARED, 2, held, result);
  check(!result.hit && !result.broadcast, "line survived reinitialization");
  finish_case();
endtask

// Random traffic over a few sets in both banks
task automatic case_random();
  int sets[$];
  line_t lines[$];
  int steps;
  case_name = "sf_random";
  if (!$value$plusargs("sf_random_steps=%d", steps)) steps = 12000;
  auto_retire = 1;
  auto_update = 1;
  update_percent = 30;
  for (int index = 0; index < 6; index++) sets.push_back(1400 + index);
  for (int index = 0; index < 30; index++) sets.push_back($urandom_range(0, SF_SETS - 1));
  for (int step = 0; step < steps; step++) begin
    int set = sets[($urandom_range(
        0, 3
    )==0)?$urandom_range(
        0, sets.size()-1
    ) : $urandom_range(
        0, 5
    )];
    line_t line = make_line(set, $urandom_range(0, 40));
    req_op_e opcodes[$] = '{
        REQ_READ_SHARED,
        REQ_READ_CLEAN,
        REQ_READ_UNIQUE,
        REQ_READ_NO_SNP,
        REQ_READ_ONCE,
        REQ_MAKE_UNIQUE,
        REQ_EVICT,
        REQ_WRITE_BACK_FULL,
        REQ_WRITE_CLEAN_FULL,
        REQ_CLEAN_UNIQUE,
        REQ_READ_NOT_SHARED_DIRTY,
        REQ_WRITE_UNIQUE_PTL
    };
    if (!line_busy.exists(line) && id_busy.size() < 80) begin
      void'(send_lookup(
          opcodes[$urandom_range(
              0, opcodes.size()-1
          )],
          $urandom_range(
              0, NUM_RN - 1
          ),
          line,
          $urandom_range(
              0, 3) == 0
      ));
    end
    if ($urandom_range(0, 2) == 0) wait_cycles(1);
  end
  wait_idle();
  auto_update = 0;
  foreach (sets[index]) begin
    if (model.lines.exists(sets[index])) begin
      foreach (model.lines[sets[index]][way])
      lines.push_back(make_line(sets[index], int'(model.lines[sets[index]][way].tag)));
    end
  end
  verify_lines(lines);
  check(park_cycles > 0, "random traffic never parked a lookup");
  finish_case();
endtask

// Reset in the middle of traffic, then a request at the first chance
task automatic case_reset_mid_traffic();
  sf_rsp_t result;
  case_name   = "sf_reset_mid_traffic";
  auto_update = 1;
  for (int step = 0; step < 200; step++) begin
    line_t line = make_line(1500 + step % 4, $urandom_range(0, 30));
    if (!line_busy.exists(line) && id_busy.size() < 80)
      void'(send_lookup(REQ_READ_SHARED, $urandom_range(0, NUM_RN - 1), line));
  end
  wait_cycles(25);
  auto_update = 0;
  do_reset(3);
  check_init("initialization after a reset in traffic");
  lookup_now(REQ_READ_SHARED, 1, make_line(1500, 1), result);
  check(!result.hit, "line survived reset");
  finish_case();
endtask

// A miss right behind the lookup that finds a double error in its set
task automatic case_poison_bypass();
  int sets[$] = '{1700, 1703, 1706};
  req_op_e first_opcodes[$] = '{REQ_READ_NO_SNP, REQ_READ_SHARED, REQ_READ_UNIQUE};
  req_op_e miss_opcodes[$] = '{REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_READ_CLEAN};
  int bad_ways[$];
  logic [77:0] bad_words[$];
  logic [77:0] words[SF_WAYS];
  line_t lines[$];
  int poison_count;
  case_name = "sf_poison_bypass";
  same_set_double_cycles = 0;

  foreach (sets[round]) begin
    int set = sets[round];
    int way;
    int first_id;
    int miss_id;
    line_t bad_line = make_line(set, 20 + round);
    line_t kept_line = make_line(set, 21 + round);
    line_t first_line;
    line_t miss_line = make_line(set, 300 + round);

    // Full set, then two bits flipped in the way of one line
    fill_set(set, 20, SF_WAYS);
    wait_idle();
    find_way(bad_line, way);
    check(way >= 0, "line to damage not found in the macros");
    peek_set(set, words);
    flip_bit(set, way, 4 + round * 9);
    flip_bit(set, way, 47 + round * 5);
    words[way][4+round*9]  = ~words[way][4+round*9];
    words[way][47+round*5] = ~words[way][47+round*5];
    bad_ways.push_back(way);
    bad_words.push_back(words[way]);
    model.plant_double(set, way, line_tag(bad_line), 1);

    // Back to back, so the miss is in S3 while the first lookup is in S4
    case (round)
      0: first_line = kept_line;
      1: first_line = make_line(set, 200);
      default: first_line = bad_line;
    endcase
    first_id = send_lookup(first_opcodes[round], 2, first_line);
    miss_id  = send_lookup(miss_opcodes[round], 3, miss_line);
    wait_answer(first_id);
    wait_answer(miss_id);
    check(accept_cycle[miss_id] == accept_cycle[first_id] + 1, $sformatf(
          "lookups accepted %0d cycles apart", accept_cycle[miss_id] - accept_cycle[first_id]));
    check(answer[miss_id].broadcast && !answer[miss_id].hit,
          "miss behind the double error not broadcast");
    release_id(first_id, first_line);
    release_id(miss_id, miss_line);
    wait_idle();
  end

  check(same_set_double_cycles >= sets.size(), $sformatf(
        "a lookup sat in S3 behind a new double error of its set %0d times, expected %0d",
        same_set_double_cycles,
        sets.size()
        ));

  // One table entry per damaged way
  poison_count = 0;
  for (int index = 0; index < POISON_ENTRIES; index++) begin
    if (stat.poison[index].valid) poison_count++;
  end
  check(poison_count == sets.size(), $sformatf(
        "%0d poisoned-way entries for %0d damaged ways", poison_count, sets.size()));
  check(!stat.poison_overflow, "poisoned-way table overflowed");
  foreach (sets[round]) begin
    int entries = 0;
    for (int index = 0; index < POISON_ENTRIES; index++) begin
      if (stat.poison[index].valid && stat.poison[index].set == sf_set_t'(sets[round])
          && stat.poison[index].way == sf_way_t'(bad_ways[round]))
        entries++;
    end
    check(entries == 1, $sformatf(
          "set %0d way %0d is in the table %0d times", sets[round], bad_ways[round], entries));
  end

  // The damaged word is never rewritten
  foreach (sets[round]) begin
    peek_set(sets[round], words);
    check(words[bad_ways[round]] == bad_words[round], $sformatf(
          "poisoned way %0d of set %0d was written", bad_ways[round], sets[round]));
  end

  // The rest of each set is intact and the missed lines stay out
  foreach (sets[round]) begin
    foreach (model.lines[sets[round]][way])
    lines.push_back(make_line(sets[round], int'(model.lines[sets[round]][way].tag)));
    lines.push_back(make_line(sets[round], 300 + round));
  end
  verify_lines(lines);
  finish_case();
endtask

// A slot retires in each cycle around the S3 match of a lookup of its line.
// However the retire falls, the lookup must be answered soon after it.
task automatic case_park_slot_retires_in_s4();
  sf_rsp_t result;
  int set = 900;
  int holder;
  int id;
  int retire_in_s4 = 0;
  line_t victim_line;
  case_name = "sf_park_slot_retires_in_s4";
  auto_retire = 0;
  fill_set(set, 100, SF_WAYS);
  for (int delay = 0; delay < 4; delay++) begin
    int waited = 0;
    begin
      int victims_before = victims_seen;
      lookup_now(REQ_READ_SHARED, 1, make_line(set, 200 + delay), result);
      check(victims_seen == victims_before + 1, "full set allocated without a victim");
    end
    wait_cycles(1);
    holder = int'(victim_held.slot);
    victim_line = victim_held.line;
    check(slot_busy[holder], "victim slot not held");

    // Retire the slot a set number of cycles after the lookup reaches S2
    id = send_lookup(REQ_READ_SHARED, 2, victim_line);
    do @(negedge clk); while (!(u_dut.s2_valid_r && (u_dut.s2_op_r.req.id == id_t'(id))));
    wait_cycles(delay);
    slot_retire_at[holder] = cycle;
    @(posedge clk);
    #2;
    if (u_dut.s4_valid_r && (u_dut.s4_op_r.req.id == id_t'(id)) && binv_retire[holder])
      retire_in_s4++;

    while (!answer.exists(id)) begin
      @(negedge clk);
      waited++;
      if (waited > 200)
        fail($sformatf("lookup of a slot that retired %0d cycles after its S2 never replayed", delay));
    end
    check(!answer[id].hit, "lookup of the evicted line hit");
    release_id(id, victim_line);
    wait_idle();
  end
  check(retire_in_s4 == 1, $sformatf(
        "the retire met the lookup in S4 in %0d of 4 timings, expected 1", retire_in_s4));
  auto_retire = 1;
  finish_case();
endtask

// With the poisoned-way table overflowed, every lookup is answered broadcast
// and writes nothing, whether it hits or misses and whatever its opcode.
task automatic case_overflow_writes_nothing();
  sf_rsp_t result;
  line_t held = make_line(1201, 5);
  line_t absent = make_line(1305, 3);
  req_op_e opcodes[$];
  case_name = "sf_overflow_writes_nothing";
  check(stat.poison_overflow, "the poisoned-way table has not overflowed");
  opcodes = '{REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_MAKE_UNIQUE, REQ_EVICT, REQ_WRITE_BACK_FULL};
  foreach (opcodes[index]) begin
    lookup_now(opcodes[index], 3 + index, held, result);
    check(result.broadcast, "lookup during overflow not broadcast");
    lookup_now(REQ_READ_NO_SNP, 0, held, result);
    check(result.hit && result.state == SF_U && result.owner == 1 && result.presence == 32'h2,
          $sformatf("%s during overflow changed the entry", opcodes[index].name()));
    lookup_now(opcodes[index], 3 + index, absent, result);
    lookup_now(REQ_READ_NO_SNP, 0, absent, result);
    check(!result.hit, $sformatf("%s miss during overflow allocated", opcodes[index].name()));
  end
  finish_case();
endtask

// Parked lookups fill the park table, and later lookups wait at the input
task automatic case_park_full();
  sf_rsp_t result;
  int set = 1000;
  int ids[$];
  line_t lines[$];
  case_name = "sf_park_full";
  auto_retire = 0;
  fill_set(set, 100, SF_WAYS);
  for (int index = 0; index < NUM_BINV; index++) begin
    lookup_now(REQ_READ_SHARED, 6, make_line(set, 400 + index), result);
  end
  check(binv_free == '0, "slots not all busy");

  // Back to back, so that up to three new lookups are between S2 and S4
  for (int index = 0; index < ahn_sf_pkg::SF_PARK_DEPTH + 4; index++) begin
    lines.push_back(make_line(set, 600 + index));
    ids.push_back(send_lookup(REQ_READ_SHARED, 8, lines[index]));
  end
  wait_cycles(60);
  foreach (ids[index]) check(!answer.exists(ids[index]), "lookup answered with no free slot");

  auto_retire = 1;
  retire_all_slots();
  foreach (ids[index]) begin
    wait_answer(ids[index]);
    release_id(ids[index], lines[index]);
  end
  wait_idle();
  finish_case();
endtask

// The error event carries the whole line address of the operation that found
// the double error, with the way in bits 3 to 0. A poison clear has no line.
task automatic expect_error_address(int id, pa_t expected, string what);
  err_event_t seen = '0;
  longint start = cycle;
  while (!answer.exists(id)) begin
    @(negedge clk);
    if (err.valid) seen = err;
    if (cycle - start > QUIET_LIMIT) fail($sformatf("no answer for ID %0d", id));
  end
  check(seen.valid && seen.addr == expected, $sformatf(
        "%s: error address expected %h seen %h (valid %0b)", what, expected, seen.addr, seen.valid));
  check(seen.txn_id == TXN_W'(id), $sformatf(
        "%s: error TxnID expected %0d seen %0d", what, id, seen.txn_id));
endtask

function automatic pa_t error_address(line_t line, int way);
  pa_t address = {line, LINE_OFFSET_W'(0)};
  address[SF_WAY_W-1:0] = SF_WAY_W'(way);
  return address;
endfunction

task automatic damage_way(int set, line_t held, int first, int second, output int way);
  wait_idle();
  find_way(held, way);
  check(way >= 0, "line to damage not found in the macros");
  flip_bit(set, way, first);
  flip_bit(set, way, second);
  model.plant_double(set, way, line_tag(held), 1);
endtask

task automatic case_error_address();
  sf_rsp_t result;
  int set = 1810;
  int way;
  int id;
  line_t held = make_line(set, 40, 3);
  line_t asked = make_line(set, 12'hA5C, 11);
  line_t updated = make_line(set + 1, 41, 9);
  pa_t expected;
  longint start;
  case_name = "sf_error_address";

  // Start from an empty poisoned-way table
  @(posedge clk);
  #2;
  ctrl.reinit = 1'b1;
  wait_cycles(2);
  model.reset();
  check_init("reinitialization");

  // Found by a lookup of another line of the set
  lookup_now(REQ_READ_SHARED, 4, held, result);
  lookup_now(REQ_READ_SHARED, 5, make_line(set, 41, 3), result);
  damage_way(set, held, 5, 61, way);
  id = send_lookup(REQ_READ_CLEAN, 6, asked);
  expect_error_address(id, error_address(asked, way), "lookup");
  release_id(id, asked);

  // Found by an update
  lookup_now(REQ_READ_SHARED, 7, make_line(set + 1, 40, 9), result);
  lookup_now(REQ_READ_SHARED, 8, updated, result);
  damage_way(set + 1, make_line(set + 1, 40, 9), 9, 70, way);
  id = take_id();
  line_busy[updated] = 1;
  send_update(id, updated, SF_S, 8, 32'h0000_0100);
  expect_error_address(id, error_address(updated, way), "update");
  release_id(id, updated);

  // Found by the poison clear of another way of the set
  damage_way(set, make_line(set, 41, 3), 14, 33, way);
  expected = '0;
  expected[SF_SET_LSB+:SF_SET_W] = SF_SET_W'(set);
  expected[SF_WAY_W-1:0] = SF_WAY_W'(way);
  @(posedge clk);
  #2;
  ctrl.poison_clear = 1'b1;
  ctrl.poison_clear_index = 2'd0;
  start = cycle;
  while (!err.valid) begin
    @(negedge clk);
    if (cycle - start > 100) fail("poison clear found no error");
  end
  check(err.addr == expected, $sformatf(
        "poison clear: error address expected %h seen %h", expected, err.addr));
  while (stat.poison[0].valid) begin
    @(negedge clk);
    if (cycle - start > 100) fail("poison entry not cleared");
  end
  model.clear_way(set);
  finish_case();
endtask

// A broadcast lookup in a poisoned set writes nothing, whatever its opcode, and
// an update of the line without the broadcast mark is dropped. The line stays
// unrecorded and every later lookup of it broadcasts again.
task automatic case_broadcast_writes_nothing();
  sf_rsp_t result;
  int set = 1830;
  int way;
  line_t damaged = make_line(set, 60);
  line_t kept = make_line(set, 61);
  req_op_e opcodes[$] = '{REQ_READ_SHARED, REQ_READ_CLEAN, REQ_READ_NOT_SHARED_DIRTY,
                          REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE};
  case_name = "sf_broadcast_writes_nothing";
  lookup_now(REQ_READ_SHARED, 2, damaged, result);
  lookup_now(REQ_READ_UNIQUE, 3, kept, result);
  damage_way(set, damaged, 22, 57, way);
  lookup_now(REQ_READ_SHARED, 4, damaged, result);
  check(result.broadcast && !result.hit, "lookup that found the double error not broadcast");

  foreach (opcodes[index]) begin
    line_t line = make_line(set, 70 + index);
    lookup_now(opcodes[index], 5 + index, line, result);
    check(result.broadcast && !result.hit, $sformatf(
          "%s miss in a poisoned set not broadcast", opcodes[index].name()));
    lookup_now(REQ_READ_NO_SNP, 0, line, result);
    check(result.broadcast && !result.hit, $sformatf(
          "%s broadcast lookup wrote an entry", opcodes[index].name()));
    update_now(line, SF_U, 5 + index, rn_mask_t'(1) << (5 + index), result);
    check(result.dropped, $sformatf(
          "update after a %s broadcast lookup was not dropped", opcodes[index].name()));
    lookup_now(REQ_READ_ONCE, 1, line, result);
    check(result.broadcast && !result.hit, $sformatf(
          "update after a %s broadcast lookup wrote an entry", opcodes[index].name()));
  end

  // The recorded line of the set is untouched and still hits normally
  lookup_now(REQ_READ_NO_SNP, 0, kept, result);
  check(result.hit && !result.broadcast && result.state == SF_U && result.owner == 3,
        "recorded line of the poisoned set changed");
  finish_case();
endtask

// An update that follows a broadcast lookup writes the holders it carries into
// a way of its own, poisoned set or not, so that the copies it reports stay
// recorded after software clears the poisoned way. An update without that
// mark is still dropped when its line has no entry. With every slot busy the
// marked update parks like a lookup, and with the park table full as well it
// is answered retry and sent again.
task automatic case_broadcast_update_records();
  sf_rsp_t result;
  int set = 1850;
  int way;
  int id;
  int retries;
  int ids[$];
  line_t damaged = make_line(set, 80);
  line_t read = make_line(set, 81);
  line_t plain = make_line(set, 82);
  line_t late = make_line(set, 83);
  line_t later = make_line(set, 84);
  longint start;
  case_name = "sf_broadcast_update_records";

  // Start from an empty poisoned-way table
  @(posedge clk);
  #2;
  ctrl.reinit = 1'b1;
  wait_cycles(2);
  model.reset();
  check_init("reinitialization");

  lookup_now(REQ_READ_SHARED, 2, damaged, result);
  damage_way(set, damaged, 17, 44, way);
  lookup_now(REQ_READ_SHARED, 10, read, result);
  check(result.broadcast && !result.hit, "read in the poisoned set not broadcast");
  update_now(read, SF_S, 10, 32'h0000_0500, result, 1);
  check(!result.dropped && !result.hit && !result.retry, "marked update in a poisoned set not written");
  lookup_now(REQ_READ_NO_SNP, 0, read, result);
  check(result.hit && !result.broadcast && result.state == SF_S && result.presence == 32'h0000_0500,
        "line of the marked update not recorded with its holders");
  update_now(plain, SF_S, 3, 32'h0000_0008, result);
  check(result.dropped, "update without the broadcast mark allocated");

  // The clear leaves the recorded line as it is
  @(posedge clk);
  #2;
  ctrl.poison_clear = 1'b1;
  ctrl.poison_clear_index = 2'd0;
  start = cycle;
  while (stat.poison[0].valid) begin
    @(negedge clk);
    if (cycle - start > 100) fail("poison entry not cleared");
  end
  model.clear_way(set);
  lookup_now(REQ_READ_NO_SNP, 0, read, result);
  check(result.hit && result.presence == 32'h0000_0500, "recorded line lost by the clear");

  // Full set and every slot busy: the marked update parks until a slot frees
  fill_set(set, 100, SF_WAYS - 1);
  auto_retire = 0;
  fill_set(set + 2, 100, SF_WAYS);
  for (int index = 0; index < NUM_BINV; index++) begin
    lookup_now(REQ_READ_SHARED, 6, make_line(set + 2, 200 + index), result);
  end
  check(binv_free == '0, "slots not all busy");
  retries = update_retries;
  id = take_id();
  line_busy[late] = 1;
  send_update(id, late, SF_U, 7, 32'h0000_0080, 1);
  wait_cycles(60);
  check(!answer.exists(id) && update_retries == retries, "marked update in a full set did not park");
  auto_retire = 1;
  retire_all_slots();
  wait_answer(id);
  check(!answer[id].dropped && !answer[id].retry, "parked update did not record");
  release_id(id, late);
  lookup_now(REQ_READ_NO_SNP, 0, late, result);
  check(result.hit && result.state == SF_U && result.owner == 7, "parked update's line not recorded");
  wait_idle();

  // Park table full as well: the marked update is retried until there is room
  auto_retire = 0;
  for (int index = 0; index < NUM_BINV; index++) begin
    lookup_now(REQ_READ_SHARED, 6, make_line(set + 2, 300 + index), result);
  end
  check(binv_free == '0, "slots not all busy again");
  for (int index = 0; index < ahn_sf_pkg::SF_PARK_DEPTH; index++) begin
    ids.push_back(send_lookup(REQ_READ_SHARED, 8, make_line(set + 2, 400 + index)));
  end
  start = cycle;
  while (u_dut.park_free_count != 0) begin
    @(negedge clk);
    if (cycle - start > 200) fail("park table did not fill");
  end
  retries = update_retries;
  id = take_id();
  line_busy[later] = 1;
  send_update(id, later, SF_S, 9, 32'h0000_0200, 1);
  wait_cycles(60);
  check(!answer.exists(id) && update_retries > retries, "marked update with the park table full not retried");
  auto_retire = 1;
  retire_all_slots();
  wait_answer(id);
  check(!answer[id].dropped && !answer[id].retry, "retried update did not record");
  release_id(id, later);
  foreach (ids[index]) begin
    wait_answer(ids[index]);
    release_id(ids[index], make_line(set + 2, 400 + index));
  end
  lookup_now(REQ_READ_NO_SNP, 0, later, result);
  check(result.hit && result.state == SF_S && result.presence == 32'h0000_0200, "retried update's line not recorded");
  finish_case();
endtask

task automatic run_cases();
  case_init_random();
  case_latency();
  case_lookup_write_table();
  case_owner_leaves();
  case_update();
  case_victim_choice();
  case_same_set_bank_conflict();
  case_binv_park_replay();
  case_park_slot_retires_in_s4();
  case_park_full();
  case_ecc_single();
  case_ecc_poison_dirty();
  case_poison_clear();
  case_poison_overflow();
  case_overflow_writes_nothing();
  case_reinit();
  case_random();
  case_reset_mid_traffic();
  case_poison_bypass();
  case_error_address();
  case_broadcast_writes_nothing();
  case_broadcast_update_records();
endtask

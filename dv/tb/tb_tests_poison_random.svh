// Random traffic over filter sets whose poisoned ways are cleared under traffic

  // Pool of 20 lines in each of four sets, set i holding lines POISON_BASE + i * 1024 + j * 4096.
  // Twenty lines keep back-invalidation busy in sets of 16 ways.
  localparam int POISON_SETS = 4;
  localparam int POISON_LINES = 20;
  localparam longint unsigned POISON_BASE = (5 << 16) + 'h101;
  localparam int POISON_ROUNDS = 10;

  int poison_clears;
  int poison_clears_in_flight;
  longint poison_reads_in_flight;
  longint poison_batch_reads;

  function int poison_set(int i);
    return int'((POISON_BASE + longint'(i) * (SF_SETS / POISON_SETS)) % SF_SETS);
  endfunction

  function longint unsigned poison_k(int i, int j);
    return POISON_BASE + longint'(i) * (SF_SETS / POISON_SETS) + longint'(j) * SF_SETS;
  endfunction

  function int line_set(line_t line);
    return int'((line >> 4) & (SF_SETS - 1));
  endfunction

  // WriteUnique and WriteNoSnp stay off the pool, because the reference model does not
  // predict them on a broadcast lookup. No line is picked from the cache and no exclusive
  // is sent, so that a set can be kept free of new lookups around its clear.
  function void poison_traffic();
    for (int r = 0; r < NUM_RN; r++) begin
      tb_traffic t = env.rn[r].tr;
      t.enable = 1;
      t.fresh = 0;
      t.pool_base = POISON_BASE;
      t.pool_size = POISON_SETS * POISON_LINES;
      t.pool_stride = SF_SETS / POISON_SETS;
      t.budget = -1;
      t.max_out = 4;
      t.class_mask = 4'b1111;
      t.part_lo = 0;
      t.part_hi = NUM_PART - 1;
      t.own_line_percent = 0;
      t.w_clean_unique = 2;
      t.w_make_unique = 1;
      t.w_clean_shared = 1;
      t.w_clean_invalid = 1;
      t.w_make_invalid = 1;
      t.w_write_unique = 0;
      t.w_excl_read = 0;
      t.excl_percent = 0;
      t.w_no_snp_pool = 6;
      t.atomic_percent = 4;
      t.skip_set = -1;
    end
  endfunction

  // Filter state the reference model expects for each line it has seen
  function void model_sf_states(output int states[line_t]);
    int lines = cm_sf_lines();
    states.delete();
    for (int i = 0; i < lines; i++) begin
      longint line;
      int holders, state, owner, presence;
      tb_ctx::model(cm_sf_line(i, line, holders, state, owner, presence));
      states[line_t'(line)] = state;
    end
  endfunction

  function bit held_anywhere(line_t line);
    for (int r = 0; r < NUM_RN; r++) if (env.rn[r].state(line) != ST_I) return 1;
    return 0;
  endfunction

  // Two bits flip in one way of the set: the entry of a held line, or else a free way. The
  // model is told only when a way was found.
  task flip_way(int set, longint line, output int way);
    vif.sf_flip_set = set;
    vif.sf_flip_line = line;
    vif.sf_flip_req++;
    while (vif.sf_flip_done != vif.sf_flip_req) @(negedge vif.clk);
    way = vif.sf_flip_way;
    if (way >= 0) tb_ctx::model(cm_sf_poison(set, way, line));
  endtask

  // With traffic stopped, a double error goes into set i and a ReadShared of a line without
  // an entry finds it. Returns the poisoned-way table index.
  task inject_double_error(int i, output int index);
    int set = poison_set(i);
    int states[line_t];
    longint unsigned held_k[$];
    longint unsigned free_k[$];
    longint unsigned k;
    int way = -1, reader;
    logic [31:0] entry;
    string what;

    env.traffic(0);
    wait_idle();
    model_sf_states(states);
    for (int j = 0; j < POISON_LINES; j++) begin
      line_t line = k_line(poison_k(i, j));
      if (held_anywhere(line)) held_k.push_back(poison_k(i, j));
      else if (!states.exists(line) || states[line] == SF_I) free_k.push_back(poison_k(i, j));
    end
    `TB_ASSERT($sformatf("set %0d has a line without an entry", set), free_k.size() != 0)

    // The entry of a held line, or a free way
    if (held_k.size() != 0 && tb_rng::chance(50)) begin
      k = held_k[tb_rng::below(held_k.size())];
      flip_way(set, longint'(k_line(k)), way);
      `TB_ASSERT($sformatf("held line %0d has a way in set %0d", k, set), way >= 0)
      what = $sformatf("double error in the entry of held line %0d (set %0d way %0d)", k, set, way);
    end else begin
      k = free_k[tb_rng::below(free_k.size())];
      flip_way(set, -1, way);
      if (way < 0) begin
        // Every way valid: any line with an entry will do
        foreach (states[line])
          if (way < 0 && line_set(line) == set && states[line] != SF_I) begin
            flip_way(set, longint'(line), way);
          end
      end
      `TB_ASSERT($sformatf("set %0d has a way to flip", set), way >= 0)
      what = $sformatf("double error in way %0d of set %0d", way, set);
    end

    // The first lookup of the set finds it
    do reader = tb_rng::below(NUM_RN); while (env.rn[reader].state(k_line(k)) != ST_I);
    env.rn[reader].cmd_req(REQ_READ_SHARED, k, tb_rng::below(NUM_CLASS), tb_rng::below(NUM_PART));
    wait_idle();
    `TB_CHECK({what, ": error status after the poisoning lookup"}, 1 << ERR_SF_UNCORRECTABLE, cm_log_status())
    check_one_error();
    index = -1;
    for (int e = 0; e < 4; e++) begin
      apb_read(REG_SF_POISON + 4 * e, entry);
      if (entry[31] && entry[11:0] == 12'(set)) begin
        `TB_CHECK({what, $sformatf(": SF_POISON(%0d)", e)}, {1'b1, 11'h0, 4'(way), 4'h0, 12'(set)}, entry)
        `TB_CHECK({what, ": table entries of the set"}, -1, index)
        index = e;
      end
    end
    `TB_ASSERT({what, ": the poisoned way is in the table"}, index >= 0)
    env.traffic(1);
  endtask

  function int reads_in_set(int set);
    int n = 0;
    for (int r = 0; r < NUM_RN; r++)
      foreach (env.rn[r].ot[t])
        if (line_set(pa_line(env.rn[r].ot[t].req.addr)) == set && req_kind(env.rn[r].ot[t].req.opcode) == KIND_READ)
          n++;
    return n;
  endfunction

  function int requests_in_set(int set);
    int n = 0;
    for (int r = 0; r < NUM_RN; r++)
      foreach (env.rn[r].ot[t]) if (line_set(pa_line(env.rn[r].ot[t].req.addr)) == set) n++;
    return n;
  endfunction

  // Software's clear of set i, with traffic running: every cache is flushed while the way is
  // still in the table, then the table entry is cleared. Whether a lookup near the clear
  // broadcasts depends on the cycle it enters the filter pipeline, which the model cannot see,
  // so new requests to the set are held from the end of the flush until SF_POISON reads VALID
  // 0. Reads of the set are sent in that gap on slow memory, and their copies arrive after the
  // clear.
  task clear_under_traffic(int i, int index);
    int set = poison_set(i);
    int states[line_t];
    longint unsigned batch_k[$];
    int batch_r[$];
    int used_r[int];
    int in_flight;
    logic [31:0] entry;
    longint start;
    req_op_e reads[5] = '{REQ_READ_SHARED, REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_READ_CLEAN,
                          REQ_READ_NOT_SHARED_DIRTY};

    // Flush under traffic
    for (int r = 0; r < NUM_RN; r++) env.rn[r].cmd_flush_all();
    start = tb_ctx::cycle;
    for (int r = 0; r < NUM_RN; r++)
      while (env.rn[r].cmds.size() != 0) begin
        @(negedge vif.clk);
        if (tb_ctx::cycle - start > 50000) tb_ctx::fail($sformatf("flush before the clear of set %0d stalled", set));
      end

    // No new lookups of the set
    for (int r = 0; r < NUM_RN; r++) env.rn[r].tr.skip_set = set;
    start = tb_ctx::cycle;
    while (requests_in_set(set) != 0) begin
      @(negedge vif.clk);
      if (tb_ctx::cycle - start > 50000) tb_ctx::fail($sformatf("requests of set %0d did not drain", set));
    end

    // Reads on lines without an entry, from requesters without a copy
    mem_latency(300, 700);
    model_sf_states(states);
    for (int j = 0; j < POISON_LINES && batch_k.size() < 3; j++) begin
      longint unsigned k = poison_k(i, (j + tb_rng::below(POISON_LINES)) % POISON_LINES);
      line_t line = k_line(k);
      int r;
      bit taken = 0;
      foreach (batch_k[b]) if (batch_k[b] == k) taken = 1;
      if (taken || held_anywhere(line) || (states.exists(line) && states[line] != SF_I)) continue;
      do r = tb_rng::below(NUM_RN); while (used_r.exists(r));
      used_r[r] = 1;
      env.rn[r].cmd_req(reads[tb_rng::below(5)], k, tb_rng::below(NUM_CLASS), tb_rng::below(NUM_PART));
      batch_k.push_back(k);
      batch_r.push_back(r);
    end
    poison_batch_reads += batch_k.size();

    // Each read has looked up once its home ID has sent a message
    start = tb_ctx::cycle;
    foreach (batch_k[b])
      while (!cm_line_active(longint'(k_line(batch_k[b]))) &&
             (env.rn[batch_r[b]].cmds.size() != 0 || env.rn[batch_r[b]].busy.exists(k_line(batch_k[b])))) begin
        @(negedge vif.clk);
        if (tb_ctx::cycle - start > 20000)
          tb_ctx::fail($sformatf("read of line %0d in set %0d did not start", batch_k[b], set));
      end

    // The clear, and its effect seen in SF_POISON
    in_flight = reads_in_set(set);
    apb_write(REG_SF_POISON_CLEAR, index);
    start = tb_ctx::cycle;
    do begin
      apb_read(REG_SF_POISON + 4 * index, entry);
      if (tb_ctx::cycle - start > 1000) tb_ctx::fail($sformatf("poisoned way of set %0d not cleared", set));
    end while (entry[31]);
    tb_ctx::model(cm_sf_poison_clear(set));
    poison_clears++;
    if (in_flight != 0) poison_clears_in_flight++;
    poison_reads_in_flight += in_flight;
    if (tb_ctx::trace)
      $display("%0d clear of set %0d with %0d reads of the set in flight", tb_ctx::cycle, set, in_flight);

    mem_latency(20, 250);
    for (int r = 0; r < NUM_RN; r++) env.rn[r].tr.skip_set = -1;
  endtask

  // Rounds poison set round % 4 and clear the set poisoned in the round before, so traffic
  // always runs on a poisoned set while another is cleared
  task t_poison_clear_random();
    int index[POISON_SETS];
    int last = -1;
    atomics_on();
    mix_stash();
    mem_latency(20, 250);
    poison_traffic();
    cycles(2000);

    for (int round = 0; round < POISON_ROUNDS; round++) begin
      int i = round % POISON_SETS;
      inject_double_error(i, index[i]);
      cycles(tb_rng::range(500, 2000));
      if (last >= 0) begin
        clear_under_traffic(last, index[last]);
        cycles(tb_rng::range(200, 1000));
      end
      last = i;
    end
    clear_under_traffic(last, index[last]);
    cycles(1000);
    env.traffic(0);
    wait_idle();

    $display("%s: %0d poisoned-way clears, %0d with reads of the set in flight (%0d reads in all, %0d sent in the gaps)",
             tb_ctx::test, poison_clears, poison_clears_in_flight, poison_reads_in_flight, poison_batch_reads);
    print_mix();
    print_stash();
    `TB_CHECK("poisoned-way clears", POISON_ROUNDS, poison_clears)
    `TB_ASSERT("a clear met reads of its set in flight", poison_clears_in_flight > 0)
  endtask

// Tests of the error rows: stray data beats, broadcast lookups and snoop errors of stashes

  function int unexpected_dat_status();
    return 1 << ERR_UNEXPECTED_DAT;
  endfunction

  // ------------------------------------------------------------------
  // Operand beats from another node, a repeated beat, and DataID 2 or 3. The stray beat is
  // dropped and logged, and the atomic completes on its real operand, which is held back so
  // that the stray beat reaches the home first.

  task t_atomic_operand_beat_checks();
    req_op_e ops[4] = '{REQ_ATOMIC_LOAD_ADD, REQ_ATOMIC_COMPARE, REQ_ATOMIC_STORE_SMAX, REQ_ATOMIC_SWAP};
    int sizes[4] = '{3, 4, 2, 0};
    int extras[5] = '{tb_rn::EXTRA_OTHER_NODE, tb_rn::EXTRA_OTHER_NODE, tb_rn::EXTRA_REPEAT,
                      tb_rn::EXTRA_DATAID_2, tb_rn::EXTRA_DATAID_3};
    string extra_names[5] = '{"operand beat from another requester", "operand beat from a node outside the requesters",
                              "repeated DataID 0", "DataID 2", "DataID 3"};
    longint unsigned k = 90000;
    int n = 0;
    atomics_on();
    mem_latency(20, 60);
    foreach (extras[e])
      foreach (ops[i])
        for (int dirty = 0; dirty < 2; dirty++) begin
          int r = n % NUM_RN;
          int holder = (n + 9) % NUM_RN;
          int other = (n + 17) % NUM_RN;
          int offset = (n % 2 ? 40 : 8) & ~((1 << sizes[i]) - 1);
          longint dropped = cm_unexpected_dat();
          string what = $sformatf("%s with %s, line %s", ops[i].name(), extra_names[e],
                                  dirty ? "from a dirty holder" : "from memory");
          if (dirty) make_holder(holder, holder, k, ST_UD);
          env.rn[r].operand_extra = extras[e];
          env.rn[r].operand_extra_src = e == 1 ? STRAY_NID : rn_nid(other);
          env.rn[r].operand_extra_err = n % 3 == 2 ? RESPERR_DERR : RESPERR_OK;
          env.rn[r].wr_data_delay = extras[e] == tb_rn::EXTRA_REPEAT ? 0 : 40;
          atomic_random(r, ops[i], k, sizes[i], offset, n % NUM_CLASS, n % NUM_PART);
          wait_idle();
          env.rn[r].wr_data_delay = 0;
          `TB_CHECK({what, ": stray beats the model dropped"}, dropped + 1, cm_unexpected_dat())
          `TB_CHECK({what, ": RespErr of the completion"}, RESPERR_OK, env.rn[r].last_atomic_err)
          `TB_CHECK({what, ": error status"}, unexpected_dat_status(), cm_log_status())
          if (dirty) expect_state(holder, k, ST_I);
          check_one_error();
          check_line(k, n + 5);
          k++;
          n++;
        end
  endtask

  // ------------------------------------------------------------------
  // Memory CompData from a node other than the subordinate reaches the home ahead of the real
  // data of a home read. It is dropped, never merged, and logged by the data buffer.

  task t_mem_data_wrong_source();
    node_t sources[3] = '{STRAY_NID, RN_BASE + 8'd3, HOME_NID};
    longint unsigned k = 91000;
    int n = 0;
    if (env.axi_build)
      tb_ctx::fail("mem_data_wrong_source runs in MESH only, because memory data never comes on the fabric in AXI");
    atomics_on();
    mem_latency(60, 120);
    foreach (sources[s])
      for (int flow = 0; flow < 3; flow++) begin
        int r = (n + 1) % NUM_RN;
        int holder = (n + 12) % NUM_RN;
        longint strays = env.sub.strays;
        longint dropped = cm_unexpected_dat();
        string what;
        if (sources[s] == RN_BASE + node_t'(r)) r = (r + 1) % NUM_RN;
        // A home read: an atomic with nobody to snoop, or a read merged with a UDP holder's bytes
        case (flow)
          0: what = "atomic home read";
          1: what = "ReadShared merged with a UDP holder";
          default: what = "ReadUnique merged with a UDP holder";
        endcase
        what = $sformatf("%s, CompData from node 0x%02h", what, sources[s]);
        if (flow != 0) make_holder(holder, holder, k, ST_UDP);
        env.sub.stray_src[k_line(k)] = sources[s];
        case (flow)
          0: atomic_random(r, REQ_ATOMIC_LOAD_ADD, k, 3, 16);
          1: env.rn[r].cmd_req(REQ_READ_SHARED, k);
          default: env.rn[r].cmd_req(REQ_READ_UNIQUE, k);
        endcase
        wait_idle();
        `TB_CHECK({what, ": stray beat sent"}, strays + 1, env.sub.strays)
        `TB_CHECK({what, ": stray beats the model dropped"}, dropped + 1, cm_unexpected_dat())
        `TB_CHECK({what, ": error status"}, unexpected_dat_status(), cm_log_status())
        check_one_error();
        flush_line(k);
        check_line(k, n + 5);
        k++;
        n++;
      end
  endtask

  // ------------------------------------------------------------------
  // Atomics and stashes on a broadcast lookup. Two bits flip in the filter way of the line (or
  // in a free way of its set), so the request's lookup finds a double error, poisons the way and
  // broadcasts. Software then flushes the line and clears the way before the line is checked.

  function int k_set(longint unsigned k);
    return int'((k_line(k) >> 4) & (SF_SETS - 1));
  endfunction

  task flip_filter_way(longint unsigned k, bit held, output int way);
    vif.sf_flip_set = k_set(k);
    vif.sf_flip_line = held ? longint'(k_line(k)) : -1;
    vif.sf_flip_req++;
    while (vif.sf_flip_done != vif.sf_flip_req) @(negedge vif.clk);
    way = vif.sf_flip_way;
    `TB_ASSERT($sformatf("filter set %0d has a way to flip (%s)", k_set(k), held ? "the line's entry" : "a free way"),
               way >= 0)
    tb_ctx::model(cm_sf_poison(k_set(k), way, held ? longint'(k_line(k)) : -1));
  endtask

  // Exactly one table entry holds the poisoned way. Software flushes the line and clears it.
  task poison_clear(longint unsigned k, int way, string what);
    logic [31:0] entry;
    longint start;
    int index = -1;
    for (int i = 0; i < 4; i++) begin
      apb_read(REG_SF_POISON + 4 * i, entry);
      if (entry[31]) begin
        `TB_CHECK({what, $sformatf(": SF_POISON(%0d)", i)}, {1'b1, 11'h0, 4'(way), 4'h0, 12'(k_set(k))}, entry)
        `TB_CHECK({what, ": valid SF_POISON entries"}, -1, index)
        index = i;
      end
    end
    `TB_ASSERT({what, ": the poisoned way is in the table"}, index >= 0)
    flush_line(k);
    apb_write(REG_SF_POISON_CLEAR, index);
    tb_ctx::model(cm_sf_poison_clear(k_set(k)));
    start = tb_ctx::cycle;
    do begin
      apb_read(REG_SF_POISON + 4 * index, entry);
      if (tb_ctx::cycle - start > 1000) tb_ctx::fail({what, ": poisoned way not cleared"});
    end while (entry[31]);
  endtask

  task t_broadcast_atomic_stash();
    req_op_e atomics[4] = '{REQ_ATOMIC_STORE_ADD, REQ_ATOMIC_LOAD_UMAX, REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE};
    int atomic_sizes[4] = '{2, 3, 1, 4};
    int atomic_holders[4] = '{HOLD_UDP, HOLD_UD, HOLD_SD, HOLD_UC};
    int stash_holders[3] = '{HOLD_UD, HOLD_SHARED, HOLD_UD};
    longint unsigned base = 92000;
    longint unsigned k;
    logic [31:0] count_before, count_after;
    int n = 0;
    atomics_on();
    require_stash();
    mem_latency(20, 80);

    for (int c = 0; c < 7; c++)
      for (int present = 0; present < 2; present++) begin
        int r = n % NUM_RN;
        int q = (n + 7) % NUM_RN;
        int helper = (n + 13) % NUM_RN;
        int t = (n + 21) % NUM_RN;
        int way;
        int h;
        bit is_atomic = c < 4;
        req_op_e op;
        longint snoops_before = 0, snoops_after = 0;
        string what;
        k = base + longint'(n) * SF_SETS;
        op = is_atomic ? atomics[c] : STASH_OP[c - 4];
        h = present ? (is_atomic ? atomic_holders[c] : stash_holders[c - 4]) : HOLD_NONE;
        what = $sformatf("%s on a broadcast lookup, %s holders", op.name(), hold_name(h));
        set_holders(k, q, helper, h);
        apb_read(REG_SF_UNCORRECTABLE, count_before);
        for (int i = 0; i < NUM_RN; i++) snoops_before += env.rn[i].stash_pulled + env.rn[i].stash_declined;
        flip_filter_way(k, present, way);

        if (is_atomic) begin
          atomic_random(r, op, k, atomic_sizes[c], 32 & ~((1 << atomic_sizes[c]) - 1), n % NUM_CLASS, n % NUM_PART);
        end else begin
          env.rn[t].stash_decline_percent = 0;
          env.rn[r].cmd_stash(op, k, 1, rn_nid(t), n % NUM_CLASS, n % NUM_PART);
        end
        wait_idle();

        // Not delivered: no stash snoop, and a StashOnce moves nothing
        for (int i = 0; i < NUM_RN; i++) snoops_after += env.rn[i].stash_pulled + env.rn[i].stash_declined;
        `TB_CHECK({what, ": stash snoops"}, snoops_before, snoops_after)
        if (is_atomic) `TB_CHECK({what, ": RespErr"}, RESPERR_OK, env.rn[r].last_atomic_err)
        expect_state(r, k, ST_I);
        expect_state(t, k, ST_I);
        if (is_atomic || op == REQ_WRITE_UNIQUE_FULL_STASH) begin
          expect_state(q, k, ST_I);
          expect_state(helper, k, ST_I);
        end else if (h == HOLD_UD) begin
          expect_state(q, k, ST_UD);
        end else if (h == HOLD_SHARED) begin
          expect_state(q, k, ST_SC);
          expect_state(helper, k, ST_SC);
        end
        apb_read(REG_SF_UNCORRECTABLE, count_after);
        `TB_CHECK({what, ": SF_UNCORRECTABLE_COUNT"}, count_before + 1, count_after)
        `TB_CHECK({what, ": error status"}, 1 << ERR_SF_UNCORRECTABLE, cm_log_status())
        check_one_error();
        poison_clear(k, way, what);
        check_line(k, n + 5);
        check_one_error();
        n++;
      end
  endtask

  // ------------------------------------------------------------------
  // A WriteUniqueFullStash whose SnpMakeInvalid to another holder is answered with an error.
  // R's Comp carries NDERR. A pull still takes R's line to the target, and a decline writes
  // nothing, so the line keeps its value in memory.

  task t_stash_wufs_holder_snoop_error();
    int holds[4] = '{HOLD_UC, HOLD_UD, HOLD_SHARED, HOLD_SD};
    longint unsigned k = 93000;
    int n = 0;
    require_stash();
    mem_latency(20, 80);
    foreach (holds[h])
      for (int pull = 0; pull < 2; pull++)
        for (int both = 0; both < 2; both++) begin
          int r = n % NUM_RN;
          int t = (n + 5) % NUM_RN;
          int q = (n + 11) % NUM_RN;
          int helper = (n + 17) % NUM_RN;
          int probe = (n + 23) % NUM_RN;
          longint pulled = env.rn[t].stash_pulled;
          longint declined = env.rn[t].stash_declined;
          string what = $sformatf("WriteUniqueFullStash over %s holders, %s, error from %s",
                                  hold_name(holds[h]), pull ? "pulled" : "declined",
                                  both ? "the holder and the target" : "the holder");
          set_holders(k, q, helper, holds[h]);
          env.rn[t].stash_decline_percent = pull ? 0 : 100;
          env.rn[q].snoop_err_beats[k_line(k)] = 2'b11;
          if (both) env.rn[t].snoop_err_beats[k_line(k)] = 2'b01;
          env.rn[r].cmd_stash(REQ_WRITE_UNIQUE_FULL_STASH, k, 1, rn_nid(t), n % NUM_CLASS, n % NUM_PART);
          wait_idle();
          `TB_CHECK({what, ": armed errors used"}, 0,
                    env.rn[q].snoop_err_beats.size() + env.rn[t].snoop_err_beats.size())
          `TB_CHECK({what, ": pulled"}, pulled + pull, env.rn[t].stash_pulled)
          `TB_CHECK({what, ": declined"}, declined + !pull, env.rn[t].stash_declined)
          expect_state(t, k, pull ? ST_UD : ST_I);
          expect_state(q, k, ST_I);
          expect_state(helper, k, ST_I);
          expect_state(r, k, ST_I);
          `TB_CHECK({what, ": error status"}, 1 << ERR_SNOOP, cm_log_status())
          check_one_error();
          probe_unique(k, probe, '{t, q, helper});
          flush_line(k);
          check_line(k, n + 3);
          k++;
          n++;
        end
  endtask

  // ------------------------------------------------------------------
  // Random mix with errors: snoop answers and requester write data carry an error at a low
  // rate wherever the reference model predicts the outcome, and home reads fail now and then

  localparam int RANDOM_SNOOP_ERR_PERCENT = 2;
  localparam int RANDOM_WRITE_ERR_PERCENT = 2;
  localparam int RANDOM_READ_ERR_PERCENT = 1;

  function void random_errors(bit on);
    for (int r = 0; r < NUM_RN; r++) begin
      env.rn[r].snoop_err_percent = on ? RANDOM_SNOOP_ERR_PERCENT : 0;
      env.rn[r].wr_err_percent = on ? RANDOM_WRITE_ERR_PERCENT : 0;
    end
    env.sub.read_err_percent = on ? RANDOM_READ_ERR_PERCENT : 0;
    env.axi.read_err_percent = on ? RANDOM_READ_ERR_PERCENT : 0;
  endfunction

  task print_random_errors();
    string kinds[3] = '{"snoop answer", "write data", "home read"};
    longint snoop_errs = 0, wr_errs = 0;
    for (int r = 0; r < NUM_RN; r++) begin
      snoop_errs += env.rn[r].snoop_errs;
      wr_errs += env.rn[r].wr_errs;
    end
    $display("%s: injected %0d snoop answer errors and %0d write data errors, error status 0x%04h", tb_ctx::test,
             snoop_errs, wr_errs, cm_log_status());
    $display("%s: %0d lost dirty lines followed up", tb_ctx::test, cm_followups());
    foreach (kinds[kind]) begin
      string line = "";
      for (int op = 0; op <= 128; op++) begin
        longint count = cm_error_count(kind, op);
        req_op_e request = req_op_e'(op);
        if (count == 0) continue;
        line = {line, $sformatf(" %s %0d", op == 128 ? "back-invalidation" : request.name(), count)};
      end
      $display("%s: %s errors by request:%s", tb_ctx::test, kinds[kind], line == "" ? " none" : line);
    end
    `TB_ASSERT("the random mix injected snoop answer errors", snoop_errs > 0)
    `TB_ASSERT("the random mix injected write data errors", wr_errs > 0)
    check_log_counts();
  endtask

// Tests of the stash requests

  function void require_stash();
    foreach (STASH_OP[i]) require_built(STASH_OP[i]);
  endfunction

  // Random mix: stashes on lines the requester does not hold, some declined at random
  function void mix_stash();
    foreach (STASH_OP[i]) if (!req_supported(STASH_OP[i])) return;
    for (int r = 0; r < NUM_RN; r++) begin
      env.rn[r].stash_percent = 6;
      env.rn[r].stash_decline_percent = 25;
    end
  endfunction

  function void print_stash();
    longint pulled = 0, declined = 0;
    for (int r = 0; r < NUM_RN; r++) begin
      pulled += env.rn[r].stash_pulled;
      declined += env.rn[r].stash_declined;
    end
    $display("%s: stash snoops %0d pulled, %0d declined", tb_ctx::test, pulled, declined);
  endfunction

  function node_t rn_nid(int r);
    return RN_BASE + node_t'(r);
  endfunction

  function int waiting_retries(int cls);
    int n = 0;
    for (int r = 0; r < NUM_RN; r++) n += tb_retry_check::waiting_count(r, cls);
    return n;
  endfunction

  function bit retries_in_every_class();
    for (int c = 0; c < NUM_CLASS; c++)
      if (waiting_retries(c) == 0) return 0;
    return 1;
  endfunction

  // State a pulled stash leaves at its target, from the Stash table: StashOnceShared as a
  // ReadShared by T, StashOnceUnique as a ReadUnique by T, WriteUniqueFullStash UD_PD
  function int pulled_state(req_op_e op, int hold);
    case (op)
      REQ_STASH_ONCE_SHARED: return hold == HOLD_NONE ? ST_UC : ST_SC;
      REQ_STASH_ONCE_UNIQUE: return (hold inside {HOLD_UD, HOLD_UDP, HOLD_SD}) ? ST_UD : ST_UC;
      default: return ST_UD;
    endcase
  endfunction

  // A later ReadUnique by another requester snoops whatever the filter records, so a missing
  // or extra presence bit shows up as a snoop the reference model does not expect
  task probe_unique(longint unsigned k, int probe, int others[$]);
    env.rn[probe].cmd_req(REQ_READ_UNIQUE, k);
    wait_idle();
    `TB_ASSERT($sformatf("probe requester %0d holds line %0d unique", probe, k),
               env.rn[probe].state(k_line(k)) inside {ST_UC, ST_UD})
    foreach (others[i]) expect_state(others[i], k, ST_I);
  endtask

  // ------------------------------------------------------------------
  // A stash declined while retries of all four classes wait. The stash is accepted first and
  // its target holds its answer until a flood of reads has retries waiting in every class.

  task t_stash_decline_all_classes_retrying();
    localparam int R = 0;
    localparam int T = 1;
    longint unsigned k = 70000;
    longint start;
    require_stash();
    mem_latency(300, 300);
    env.rn[T].stash_decline_percent = 100;
    env.rn[T].snp_resp_delay = 1000000;

    for (int round = 0; round < 3; round++) begin
      longint declined = env.rn[T].stash_declined;
      longint retries_before[NUM_CLASS];
      for (int c = 0; c < NUM_CLASS; c++) retries_before[c] = env.sb.retries[c];
      env.rn[R].cmd_stash(STASH_OP[round], k, 1, rn_nid(T), round, 1);
      start = tb_ctx::cycle;
      while (env.rn[T].held.size() == 0) begin
        @(negedge vif.clk);
        if (tb_ctx::cycle - start > 5000) tb_ctx::fail("the stash target was never snooped");
      end

      // Reads of fresh lines in every class from the other 30 requesters
      for (int r = 2; r < NUM_RN; r++) begin
        tb_traffic t = env.rn[r].tr;
        t.enable = 1;
        t.fresh = 1;
        t.budget = 40;
        t.max_out = 8;
        t.class_mask = 4'b1111;
        t.part_lo = 0;
        t.part_hi = 3;
        t.small_read_percent = 0;
      end
      start = tb_ctx::cycle;
      while (!retries_in_every_class()) begin
        @(negedge vif.clk);
        if (tb_ctx::cycle - start > 20000) tb_ctx::fail("the flood never had retries waiting in all four classes");
      end
      foreach (env.rn[T].held[i]) env.rn[T].held[i].t = tb_ctx::cycle;

      // The decline reaches the home and R gets its response while the retries still wait
      start = tb_ctx::cycle;
      while (env.rn[R].ot.size() != 0) begin
        @(negedge vif.clk);
        if (tb_ctx::cycle - start > 20000) tb_ctx::fail("the declined stash never completed");
      end
      for (int c = 0; c < NUM_CLASS; c++)
        `TB_ASSERT($sformatf("round %0d: class %0d retries still wait when the declined stash completes", round, c),
                   waiting_retries(c) > 0)
      `TB_CHECK($sformatf("round %0d: the target declined once", round), declined + 1, env.rn[T].stash_declined)
      wait_idle();
      env.traffic(0);

      // Every retry was credited once, and nothing waits
      for (int c = 0; c < NUM_CLASS; c++) begin
        `TB_ASSERT($sformatf("round %0d: class %0d had retries", round, c), env.sb.retries[c] > retries_before[c])
        `TB_CHECK($sformatf("round %0d: class %0d PCrdGrants equal RetryAcks", round, c), env.sb.retries[c],
                  env.sb.grants[c])
        `TB_CHECK($sformatf("round %0d: class %0d retries left waiting", round, c), 0, waiting_retries(c))
      end

      // The decline narrowed the entry back, so the target is not snooped again
      probe_unique(k, 2, '{T});
      k++;
    end
    // This flood keeps up to 240 reads waiting. Each retry must see a grant of its class reach
    // its requester within 64 grants of that class, while the grant charged to it can come later.
    tb_retry_check::printed = 1;
    for (int c = 0; c < NUM_CLASS; c++) begin
      tb_retry_check::stats_t s = tb_retry_check::stats[c];
      $display("FIGURE stash_decline_all_classes_retrying %s class %0d: %0d retries, starvation wait %0d grants at worst (target 64), wait for the charged grant %0d at worst (no target)",
               tb_ctx::variant, c, env.sb.retries[c], s.worst, s.worst_charged);
      `TB_CHECK($sformatf("class %0d worst wait for the charged grant agrees with the reference model", c),
                cm_starvation_worst(c), s.worst_charged)
    end
    for (int c = 0; c < NUM_CLASS; c++) begin
      tb_retry_check::stats_t s = tb_retry_check::stats[c];
      `TB_ASSERT($sformatf("class %0d retries were measured", c), s.count > 0)
      `TB_ASSERT($sformatf("class %0d worst starvation wait of %0d grants is within 64", c, s.worst), s.worst <= 64)
    end
    env.rn[T].snp_resp_delay = 0;
  endtask

  // ------------------------------------------------------------------
  // StashOnceShared to a line the filter does not hold, pulled by the target. The target must
  // be recorded before it holds the line, so a later ReadUnique snoops it.

  task t_stash_pull_filter_miss();
    longint unsigned k = 71000;
    require_stash();
    for (int i = 0; i < 8; i++) begin
      int r = (3 * i) % NUM_RN;
      int t = (3 * i + 1) % NUM_RN;
      int probe = (3 * i + 2) % NUM_RN;
      env.rn[t].stash_decline_percent = 0;
      env.rn[r].cmd_stash(REQ_STASH_ONCE_SHARED, k, 1, rn_nid(t), i % NUM_CLASS, i % NUM_PART);
      wait_idle();
      `TB_CHECK($sformatf("iteration %0d: target pulled", i), 1, env.rn[t].stash_pulled)
      expect_state(t, k, ST_UC);
      expect_state(r, k, ST_I);
      if (i % 2 == 0) begin
        probe_unique(k, probe, '{t});
      end else begin
        // A ReadShared instead finds T as the owner and is served by DCT
        env.rn[probe].cmd_req(REQ_READ_SHARED, k);
        wait_idle();
        expect_state(t, k, ST_SC);
        expect_state(probe, k, ST_SC);
        probe_unique(k, r, '{t, probe});
      end
      env.rn[t].stash_pulled = 0;
      k++;
    end
  endtask

  // ------------------------------------------------------------------
  // Stash to a target that already holds the line, for each class. StashOnce moves nothing;
  // WriteUniqueFullStash invalidates the target's copy and delivers the new line, or writes
  // memory when declined.

  task t_stash_to_holder();
    int holds[$] = '{HOLD_UC, HOLD_UD, HOLD_UDP, HOLD_UCE, HOLD_SD, HOLD_SHARED, HOLD_STALE};
    longint unsigned k = 72000;
    int n = 0;
    require_stash();
    mem_latency(20, 80);
    foreach (STASH_OP[o])
      foreach (holds[h])
        for (int pull = 0; pull < (STASH_OP[o] == REQ_WRITE_UNIQUE_FULL_STASH ? 2 : 1); pull++) begin
          req_op_e op = STASH_OP[o];
          int r = n % NUM_RN;
          int t = (n + 9) % NUM_RN;
          int helper = (n + 18) % NUM_RN;
          int probe = (n + 27) % NUM_RN;
          int held_state;
          longint pulled = env.rn[t].stash_pulled;
          longint declined = env.rn[t].stash_declined;
          set_holders(k, t, helper, holds[h]);
          held_state = env.rn[t].state(k_line(k));
          env.rn[t].stash_decline_percent = pull ? 0 : 100;
          env.rn[r].cmd_stash(op, k, 1, rn_nid(t), n % NUM_CLASS, (5 * n) % NUM_PART);
          wait_idle();
          if (op == REQ_WRITE_UNIQUE_FULL_STASH) begin
            `TB_CHECK($sformatf("%s to a %s target: snoops answered", op.name(), hold_name(holds[h])),
                      pulled + declined + 1, env.rn[t].stash_pulled + env.rn[t].stash_declined)
            expect_state(t, k, pull ? ST_UD : ST_I);
            expect_state(helper, k, ST_I);
          end else begin
            `TB_CHECK($sformatf("%s to a %s target: no stash snoop", op.name(), hold_name(holds[h])),
                      pulled + declined, env.rn[t].stash_pulled + env.rn[t].stash_declined)
            expect_state(t, k, held_state);
          end
          expect_state(r, k, ST_I);
          probe_unique(k, probe, '{t, helper});
          k++;
          n++;
        end
  endtask

  // ------------------------------------------------------------------
  // A stash races the target's own request to the line. If the stash is ordered first, the
  // target is snooped with its request outstanding and declines. If the target's request is
  // first, the target is recorded and StashOnce moves nothing, while WriteUniqueFullStash
  // invalidates the new copy and delivers the written line.

  task t_stash_race_target_request();
    req_op_e target_ops[4] = '{REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_READ_NOT_SHARED_DIRTY, REQ_WRITE_BACK_FULL};
    longint unsigned k = 73000;
    longint snooped_busy = 0, snooped_free = 0, not_snooped = 0;
    require_stash();
    mem_latency(20, 120);
    for (int i = 0; i < 48; i++) begin
      req_op_e op = STASH_OP[i % 3];
      req_op_e own = target_ops[(i / 3) % 4];
      int r = i % NUM_RN;
      int t = (i + 7) % NUM_RN;
      int probe = (i + 19) % NUM_RN;
      int lag = (i / 12) % 4;
      longint snoops = env.rn[t].stash_pulled + env.rn[t].stash_declined;
      longint declined = env.rn[t].stash_declined;
      if (own == REQ_WRITE_BACK_FULL) make_holder(t, probe, k, ST_UD);
      env.rn[t].stash_decline_percent = 0;

      // Both leave in the same cycle or one of them a few cycles later
      if (i % 2 == 0) env.rn[r].cmd_simple(tb_rn::CMD_DELAY, k, '1, lag);
      else env.rn[t].cmd_simple(tb_rn::CMD_DELAY, k, '1, lag);
      env.rn[r].cmd_stash(op, k, 1, rn_nid(t), i % NUM_CLASS, i % NUM_PART);
      env.rn[t].cmd_req(own, k, (i + 1) % NUM_CLASS, (i + 3) % NUM_PART);
      wait_idle();

      if (env.rn[t].stash_pulled + env.rn[t].stash_declined == snoops) not_snooped++;
      else if (env.rn[t].stash_declined > declined) snooped_busy++;
      else snooped_free++;
      if (own != REQ_WRITE_BACK_FULL)
        `TB_ASSERT($sformatf("iteration %0d: target holds line %0d after its %s", i, k, own.name()),
                   env.rn[t].state(k_line(k)) != ST_I)
      probe_unique(k, probe, '{t});
      k++;
    end
    $display("%s: target snooped with its request outstanding %0d, not snooped %0d, snooped after its request %0d",
             tb_ctx::test, snooped_busy, not_snooped, snooped_free);
    `TB_ASSERT("a stash was ordered ahead of the target's own request", snooped_busy > 0)
    `TB_ASSERT("a target's own request was ordered ahead of the stash", not_snooped + snooped_free > 0)
  endtask

  // ------------------------------------------------------------------
  // Every stash class, pulled and declined, against each holder of the line, then targets
  // that are not valid. Delivery by DMT, DCT and the buffer is counted at the targets.

  task t_stash_fields();
    int holds[$] = '{HOLD_NONE, HOLD_STALE, HOLD_UC, HOLD_UD, HOLD_UDP, HOLD_UCE, HOLD_SD, HOLD_SHARED};
    longint unsigned k = 74000;
    longint from_home = 0, from_sub = 0, from_peer = 0;
    int n = 0;
    require_stash();
    mem_latency(20, 80);
    foreach (STASH_OP[o])
      foreach (holds[h])
        for (int pull = 0; pull < 2; pull++) begin
          req_op_e op = STASH_OP[o];
          int r = n % NUM_RN;
          int t = (n + 5) % NUM_RN;
          int q = (n + 11) % NUM_RN;
          int helper = (n + 17) % NUM_RN;
          int probe = (n + 23) % NUM_RN;
          longint pulled = env.rn[t].stash_pulled;
          longint declined = env.rn[t].stash_declined;
          set_holders(k, q, helper, holds[h]);
          env.rn[t].stash_decline_percent = pull ? 0 : 100;
          env.rn[r].cmd_stash(op, k, 1, rn_nid(t), n % NUM_CLASS, (3 * n) % NUM_PART);
          wait_idle();
          `TB_CHECK($sformatf("%s over %s holders: pulled", op.name(), hold_name(holds[h])), pulled + pull,
                    env.rn[t].stash_pulled)
          `TB_CHECK($sformatf("%s over %s holders: declined", op.name(), hold_name(holds[h])), declined + !pull,
                    env.rn[t].stash_declined)
          expect_state(t, k, pull ? pulled_state(op, holds[h]) : ST_I);
          expect_state(r, k, ST_I);
          if (op != REQ_STASH_ONCE_SHARED && (pull || op == REQ_WRITE_UNIQUE_FULL_STASH)) begin
            expect_state(q, k, ST_I);
            expect_state(helper, k, ST_I);
          end
          probe_unique(k, probe, '{t, q, helper});
          k++;
          n++;
        end

    // Targets that are not valid: StashOnce gets Comp_I and moves nothing, and
    // WriteUniqueFullStash runs as WriteUniqueFull
    foreach (STASH_OP[o])
      for (int bad = 0; bad < 3; bad++)
        for (int held = 0; held < 2; held++) begin
          req_op_e op = STASH_OP[o];
          int r = n % NUM_RN;
          int q = (n + 11) % NUM_RN;
          int probe = (n + 23) % NUM_RN;
          bit valid = bad != 0;
          node_t target = bad == 0 ? rn_nid((n + 5) % NUM_RN) : bad == 1 ? HOME_NID : rn_nid(r);
          longint snoops = 0;
          for (int i = 0; i < NUM_RN; i++) snoops += env.rn[i].stash_pulled + env.rn[i].stash_declined;
          if (held) make_holder(q, probe, k, ST_UD);
          env.rn[r].cmd_stash(op, k, valid, target, n % NUM_CLASS, n % NUM_PART);
          wait_idle();
          for (int i = 0; i < NUM_RN; i++) snoops -= env.rn[i].stash_pulled + env.rn[i].stash_declined;
          `TB_CHECK($sformatf("%s with target %0d (valid %0d): no stash snoop", op.name(), target, valid), 0, snoops)
          if (held) expect_state(q, k, op == REQ_WRITE_UNIQUE_FULL_STASH ? ST_I : ST_UD);
          expect_state(r, k, ST_I);
          probe_unique(k, probe, '{q});
          k++;
          n++;
        end

    stash_error_cases(k, n);
    foreach (STASH_OP[o]) begin
      stash_retry_path(STASH_OP[o], k);
      malformed_forms(STASH_OP[o], k + 1);
      k += 2;
    end

    for (int i = 0; i < NUM_RN; i++) begin
      from_home += env.rn[i].stash_from_home;
      from_sub += env.rn[i].stash_from_sub;
      from_peer += env.rn[i].stash_from_peer;
    end
    $display("%s: pulled lines delivered by the home %0d, by the subordinate %0d, by a peer %0d", tb_ctx::test,
             from_home, from_sub, from_peer);
    `TB_ASSERT("a pulled line came from the home's buffer", from_home > 0)
    `TB_ASSERT("a pulled line was forwarded by its owner", from_peer > 0)
    if (!env.axi_build) `TB_ASSERT("a pulled line came by DMT", from_sub > 0)
  endtask

  // The target answers the stash snoop with an error: logged, its DataPull honoured, and R's
  // response carries NDERR. A declined WriteUniqueFullStash then writes nothing. Bad write data
  // of a WriteUniqueFullStash sends no snoop, so the holder keeps its dirty line.
  task stash_error_cases(inout longint unsigned k, inout int n);
    foreach (STASH_OP[o])
      for (int pull = 0; pull < 2; pull++) begin
        req_op_e op = STASH_OP[o];
        int r = n % NUM_RN;
        int t = (n + 5) % NUM_RN;
        int q = (n + 11) % NUM_RN;
        int probe = (n + 23) % NUM_RN;
        make_holder(q, probe, k, ST_UC);
        env.rn[t].stash_decline_percent = pull ? 0 : 100;
        env.rn[t].snoop_err_beats[k_line(k)] = 2'b01;
        env.rn[r].cmd_stash(op, k, 1, rn_nid(t), n % NUM_CLASS, n % NUM_PART);
        wait_idle();
        `TB_CHECK($sformatf("%s answered with an error: the error was armed once", op.name()), 0,
                  env.rn[t].snoop_err_beats.size())
        expect_state(t, k, pull ? pulled_state(op, HOLD_UC) : ST_I);
        check_one_error();
        probe_unique(k, probe, '{t, q});
        k++;
        n++;
      end

    begin
      int r = n % NUM_RN;
      int t = (n + 5) % NUM_RN;
      int q = (n + 11) % NUM_RN;
      int probe = (n + 23) % NUM_RN;
      make_holder(q, probe, k, ST_UD);
      env.rn[t].stash_decline_percent = 0;
      env.rn[r].wr_data_err = 1;
      env.rn[r].cmd_stash(REQ_WRITE_UNIQUE_FULL_STASH, k, 1, rn_nid(t), 1, 5);
      wait_idle();
      expect_state(q, k, ST_UD);
      expect_state(t, k, ST_I);
      probe_unique(k, probe, '{q, t});
      k++;
      n++;
    end
  endtask

  // A stash retried while its partition is at its maximum quota, then sent on its credit and
  // pulled by its target
  task stash_retry_path(req_op_e op, longint unsigned k);
    int part = 11;
    int cls = 2;
    int t = 20;
    longint retries = env.sb.retries[cls];
    longint grants = env.sb.grants[cls];
    longint pulled = env.rn[t].stash_pulled;
    apb_write(REG_QUOTA_MAX + 4 * part, 1);
    mem_latency(600, 600);
    env.rn[1].cmd_req(REQ_READ_NO_SNP, k + 1000, cls, part);
    cycles(40);
    env.rn[t].stash_decline_percent = 0;
    env.rn[10].cmd_stash(op, k, 1, rn_nid(t), cls, part);
    wait_idle();
    `TB_ASSERT($sformatf("%s was retried", op.name()), env.sb.retries[cls] > retries)
    `TB_ASSERT($sformatf("%s was granted a credit", op.name()), env.sb.grants[cls] > grants)
    `TB_CHECK($sformatf("%s sent on its credit was pulled", op.name()), pulled + 1, env.rn[t].stash_pulled)
    apb_write(REG_QUOTA_MAX + 4 * part, 84);
    mem_latency(20, 80);
    probe_unique(k, 3, '{t});
  endtask

// Credit arbiter order and the memory debt hold

  // ------------------------------------------------------------------
  // Round robin within a class: one requester keeps eight retries of class 0 waiting while
  // each of the other 31 keeps one. The retry checker holds every RetryAck to a grant of its
  // class to the same requester within 64 grants of the class.

  task t_retry_rr_eight_vs_one();
    localparam int PART = 5;
    localparam int HEAVY = 0;
    localparam int HEAVY_BUDGET = 160;
    localparam int LIGHT_BUDGET = 24;
    int peak[NUM_RN];
    longint start;
    apb_write(REG_QUOTA_MAX + 4 * PART, 4);
    mem_latency(100, 200);
    traffic_reads_fresh(1, 4'b0001, PART, PART);
    env.clear_stats();
    for (int r = 0; r < NUM_RN; r++) begin
      env.rn[r].tr.budget = r == HEAVY ? HEAVY_BUDGET : LIGHT_BUDGET;
      env.rn[r].tr.max_out = r == HEAVY ? RETRY_DEPTH : 1;
      peak[r] = 0;
    end

    start = tb_ctx::cycle;
    while (!env.idle()) begin
      @(negedge vif.clk);
      for (int r = 0; r < NUM_RN; r++)
        if (tb_retry_check::waiting_count(r, 0) > peak[r]) peak[r] = tb_retry_check::waiting_count(r, 0);
      if (tb_ctx::cycle - start > 400000) tb_ctx::fail("time-out: the requesters did not finish their reads");
    end
    wait_idle();
    env.traffic(0);

    `TB_CHECK("retries of the heavy requester waiting at once, at most", RETRY_DEPTH, peak[HEAVY])
    for (int r = 0; r < NUM_RN; r++) begin
      longint sent = 0;
      foreach (env.rn[r].issued[op]) sent += env.rn[r].issued[op];
      if (r != HEAVY) `TB_CHECK($sformatf("retries of requester %0d waiting at once, at most", r), 1, peak[r])
      `TB_CHECK($sformatf("requester %0d reads completed", r), sent, env.rn[r].done_count)
      `TB_ASSERT($sformatf("requester %0d used its budget", r),
                 env.rn[r].done_count >= (r == HEAVY ? HEAVY_BUDGET : LIGHT_BUDGET))
      `TB_CHECK($sformatf("requester %0d retries left waiting", r), 0, tb_retry_check::waiting_count(r, 0))
    end
    `TB_CHECK("class 0 PCrdGrants equal RetryAcks", env.sb.retries[0], env.sb.grants[0])
    `TB_ASSERT("retries were measured", tb_retry_check::stats[0].count > 0)
    $display("retry_rr_eight_vs_one %s: %0d retries of class 0, peak of %0d waiting for requester %0d",
             tb_ctx::variant, env.sb.retries[0], peak[HEAVY], HEAVY);
  endtask

  // ------------------------------------------------------------------
  // Class weights and the age limit rewritten in mid-flood. Half of the requesters flood open
  // partitions and half a partition capped at its maximum quota. We replay every grant through
  // our own weighted round robin with aging, fed with the retries seen waiting on TXRSP, and the
  // class of each grant must be one that the rules allow. Grants of the capped partition must
  // also follow its turn.

  typedef struct packed {
    logic [1:0] cur;
    logic [7:0] run;
    logic [NUM_CLASS-1:0][8:0] age;
  } wrr_state_t;

  typedef struct {
    longint cycle;
    logic [15:0] weight;
    logic [7:0] limit;
  } class_cfg_t;

  typedef struct {
    longint cycle;
    int part;
  } ack_seen_t;

  // Cycles around a register write or a RetryAck in which the arbiter may still decide on the
  // old view, generous beside its pipeline to TXRSP
  localparam int ARB_SLACK = 16;

  // More states than this means the check cannot decide
  localparam int WRR_STATES_MAX = 200000;

  // Shared pool with every minimum quota at 0, and the maximum quota of the open partitions
  localparam int POOL = 84;
  localparam int OPEN_MAX = 84;

  bit wrr_next[longint];
  longint pool_open_grants;

  // Requests that hold an ID, rebuilt from what the requesters see. A request that got no
  // RetryAck held an ID at the home for part of the time from its send to its completion, and a
  // credited request from its grant. The grant is decided at most ID_LEAD cycles before the
  // requester sends on it, and the ID retires at most ID_LAG cycles after the completion.
  localparam int ID_LEAD = 16;
  localparam int ID_LAG = 16;

  longint id_sent[longint];
  int id_part[longint];
  int id_held[NUM_PART + 1][$];
  bit busy_on;

  task busy_sampler();
    while (busy_on) begin
      for (int r = 0; r < NUM_RN; r++)
        foreach (env.rn[r].ot[t]) begin
          longint key = longint'(r) * 4096 + t;
          if (env.rn[r].ot[t].phase != tb_rn::PH_RETRIED && !id_sent.exists(key)) begin
            id_sent[key] = tb_ctx::cycle;
            id_part[key] = int'(env.rn[r].ot[t].req.part_id);
          end
        end
      foreach (id_sent[key]) begin
        int r = int'(key / 4096);
        int t = int'(key % 4096);
        if (!env.rn[r].ot.exists(t)) begin
          for (longint c = id_sent[key] - ID_LEAD; c <= tb_ctx::cycle + ID_LAG; c++)
            foreach (id_held[p])
              if (p == NUM_PART || p == id_part[key]) begin
                while (id_held[p].size() <= c) id_held[p].push_back(0);
                id_held[p][c]++;
              end
          id_sent.delete(key);
        end else if (env.rn[r].ot[t].phase == tb_rn::PH_RETRIED) id_sent.delete(key);
      end
      cycles(1);
    end
  endtask

  // Most IDs that the partition (NUM_PART for all) can have had in use while a grant seen in
  // cycle t was decided
  function int busy_around(longint t, int part = NUM_PART);
    int most = 0;
    for (longint c = t - ID_LEAD; c <= t; c++)
      if (c < 0 || c >= id_held[NUM_PART].size()) return NUM_REQ_ID;
      else if (c < id_held[part].size() && id_held[part][c] > most) most = id_held[part][c];
    return most;
  endfunction

  // Successors of every state for a grant of class granted, over the register values that may
  // have been in force, every subset of the classes that may offer, and a full shared pool
  function void wrr_expand(bit states[longint], class_cfg_t cfgs[$], int cfg_first, int cfg_last,
                           logic [3:0] sure, logic [3:0] maybe, bit pool_shut, int granted);
    wrr_next.delete();
    foreach (states[key])
      for (int j = cfg_first; j <= cfg_last; j++) begin
        for (int m = 0; m < 16; m++)
          if ((4'(m) & ~maybe) == 0)
            wrr_step(wrr_state_t'(key[$bits(wrr_state_t)-1:0]), cfgs[j].weight, cfgs[j].limit, sure | 4'(m), granted);
        if (pool_shut)
          wrr_step(wrr_state_t'(key[$bits(wrr_state_t)-1:0]), cfgs[j].weight, cfgs[j].limit, 4'b1000, granted);
      end
  endfunction

  // TXRSP events before a grant the replay cannot follow
  function void show_events(tb_retry_check::event_t ev[$], int last);
    for (int j = (last > 60 ? last - 60 : 0); j <= last; j++)
      $display("retry_class_regs_mid_flood: TXRSP cycle %0d %s requester %0d class %0d partition %0d, IDs in use at most %0d",
               ev[j].cycle - env.mesh.latency, ev[j].grant ? "PCrdGrant" : " RetryAck", ev[j].rn, ev[j].cls,
               ev[j].part, busy_around(ev[j].cycle));
  endfunction

  // An age counts the grants to other classes while its class has an offer, so it starts again
  // once the class has none. It stops at 511, above the 258 that the rules let it reach.
  function automatic wrr_state_t wrr_charge(wrr_state_t s, logic [3:0] offers, int granted);
    for (int c = 0; c < NUM_CLASS; c++)
      if (c == granted || !offers[c]) s.age[c] = 0;
      else if (s.age[c] != 9'h1ff) s.age[c] = s.age[c] + 1;
    return s;
  endfunction

  // Successors of one arbiter state for a grant to class granted. Among the aged classes the
  // highest count wins, the higher class on a tie, and the winner becomes the current class with
  // a run of one. Where the rules leave it open, every reading is kept: a class that takes over
  // from itself may start a new run.
  function void wrr_step(wrr_state_t s, logic [15:0] weight, logic [7:0] limit, logic [3:0] offers,
                         int granted);
    int aged = -1;
    int turn;
    int pick;
    wrr_state_t n;
    for (int c = 0; c < NUM_CLASS; c++)
      if (offers[c] && limit != 0 && s.age[c] >= 9'(limit) && (aged < 0 || s.age[c] >= s.age[aged]))
        aged = c;
    if (aged >= 0) begin
      if (aged != granted) return;
      n = wrr_charge(s, offers, granted);
      n.cur = 2'(granted);
      n.run = 1;
      wrr_next[longint'(n)] = 1;
      return;
    end

    turn = int'(weight[4*s.cur+:4]);
    if (turn == 0) turn = 1;
    if (offers[s.cur] && int'(s.run) < turn) begin
      if (granted != int'(s.cur)) return;
      n = wrr_charge(s, offers, granted);
      n.run = s.run + 8'd1;
      wrr_next[longint'(n)] = 1;
      return;
    end

    pick = -1;
    for (int i = 1; i <= NUM_CLASS; i++)
      if (pick < 0 && offers[(int'(s.cur) + i) % NUM_CLASS]) pick = (int'(s.cur) + i) % NUM_CLASS;
    if (pick != granted) return;
    n = wrr_charge(s, offers, granted);
    n.cur = 2'(pick);
    n.run = 1;
    wrr_next[longint'(n)] = 1;
    if (pick == int'(s.cur) && s.run != 8'hff) begin
      n.run = s.run + 8'd1;
      wrr_next[longint'(n)] = 1;
    end
  endfunction

  // Class order of every logged grant. A class offers for certain when one of its retries of an
  // open partition was acknowledged at least ARB_SLACK cycles before the grant and is still
  // waiting, and that partition is surely below its maximum quota. It may offer when its only
  // waiting retries are younger or lie in the capped partition (which offers to one class at a
  // time, and only below its maximum). With every minimum quota at 0, a full shared pool holds
  // back classes 0 to 2 together in every partition and leaves class 3 its four entries, so a
  // grant of class 3 may also have been decided with class 3 alone offering, unless the IDs
  // in use show the pool open.
  //
  // Grants of the capped partition follow its turn: after a grant of class k the turn is the
  // first class after k with a waiting retry there. Every requester that retries in the capped
  // partition retries only there, so its oldest retry of each class is one of it and the turn
  // cannot lapse for want of an offer.
  function void check_class_order(class_cfg_t cfgs[$], int capped_part, output longint checked,
                                  output longint open_grants, output longint decided, output int states_max,
                                  output longint turn_checked, output longint turn_open);
    tb_retry_check::event_t ev[$];
    ack_seen_t acks[NUM_RN][NUM_CLASS][$];
    bit states[longint];
    wrr_state_t s;
    logic [3:0] turns;
    logic [3:0] allowed;
    int part_count[NUM_CLASS];
    logic [3:0] dry;
    ev = tb_retry_check::log;
    checked = 0;
    open_grants = 0;
    decided = 0;
    states_max = 0;
    turn_checked = 0;
    turn_open = 0;
    turns = '1;
    dry = '0;
    foreach (part_count[c]) part_count[c] = 0;

    // After reset the current class is unknown, and no class has waited
    s = '0;
    for (int c = 0; c < NUM_CLASS; c++) begin
      s.cur = 2'(c);
      s.run = 0;
      states[longint'(s)] = 1;
      s.run = 8'hff;
      states[longint'(s)] = 1;
    end

    foreach (ev[i]) begin
      logic [3:0] sure, maybe, part_sure, part_maybe, sure_seen, maybe_seen;
      longint t, tx;
      int k;
      int cfg_first, cfg_last;
      int busy;
      bit ambiguous;
      bit pool_shut;
      int classes_allowed;
      if (!ev[i].grant) begin
        acks[ev[i].rn][ev[i].cls].push_back('{ev[i].cycle, ev[i].part});
        if (ev[i].part == capped_part) part_count[ev[i].cls]++;
        continue;
      end
      t = ev[i].cycle;
      k = ev[i].cls;
      busy = busy_around(t);
      if (busy < POOL) pool_open_grants++;

      // Classes waiting in the capped partition, and those whose turn it can be there. A class
      // that may have had no retry waiting there since the last grant of it passes the turn on to
      // the next class that surely has one.
      part_sure = '0;
      part_maybe = '0;
      for (int r = 0; r < NUM_RN; r++)
        for (int c = 0; c < NUM_CLASS; c++)
          foreach (acks[r][c][j])
            if (acks[r][c][j].part == capped_part) begin
              if (acks[r][c][j].cycle <= t - ARB_SLACK) part_sure[c] = 1;
              else part_maybe[c] = 1;
            end
      for (int j = i + 1; j < ev.size() && ev[j].cycle <= t + ARB_SLACK; j++)
        if (!ev[j].grant && ev[j].part == capped_part) part_maybe[ev[j].cls] = 1;
      part_maybe = part_maybe & ~part_sure;
      allowed = turns;
      for (int pass = 0; pass < NUM_CLASS; pass++)
        for (int c = 0; c < NUM_CLASS; c++)
          if (allowed[c] && (dry[c] || !part_sure[c]))
            for (int step = 1; step < NUM_CLASS; step++) begin
              int n = (c + step) % NUM_CLASS;
              allowed[n] = 1;
              if (part_sure[n] && !dry[n]) break;
            end

      // Offers. Only the class whose turn it is offers the capped partition, and only below its
      // maximum.
      sure = '0;
      maybe = '0;
      for (int r = 0; r < NUM_RN; r++)
        for (int c = 0; c < NUM_CLASS; c++)
          foreach (acks[r][c][j]) begin
            bit old = acks[r][c][j].cycle <= t - ARB_SLACK;
            if (acks[r][c][j].part == capped_part) begin
              if (allowed[c]) maybe[c] = 1;
            end else if (old && busy_around(t, acks[r][c][j].part) < OPEN_MAX) sure[c] = 1;
            else maybe[c] = 1;
          end
      for (int j = i + 1; j < ev.size() && ev[j].cycle <= t + ARB_SLACK; j++)
        if (!ev[j].grant && (ev[j].part != capped_part || allowed[ev[j].cls])) maybe[ev[j].cls] = 1;
      sure_seen = sure;
      maybe_seen = maybe;
      sure[k] = 1;
      maybe = maybe & ~sure;
      foreach (acks[ev[i].rn][k][j])
        if (acks[ev[i].rn][k][j].part == ev[i].part) begin
          acks[ev[i].rn][k].delete(j);
          break;
        end

      // Turn of the capped partition
      if (ev[i].part == capped_part) begin
        if (allowed != '1) begin
          if (!allowed[k]) begin
            tb_ctx::fail($sformatf("turn of capped partition %0d: PCrdGrant of class %0d to requester %0d on TXRSP in cycle %0d, while the turn can only be at classes 0x%0h (classes waiting there 0x%0h, maybe 0x%0h)",
                                   capped_part, k, ev[i].rn, t - env.mesh.latency, allowed, part_sure, part_maybe));
            return;
          end
          if ($countones(allowed) > 1) turn_open++;
          turn_checked++;
        end
        turns = '0;
        for (int step = 1; step <= NUM_CLASS; step++) begin
          int c = (k + step) % NUM_CLASS;
          if (part_sure[c] && c != k) begin
            turns[c] = 1;
            break;
          end
          if (part_maybe[c] || c == k) turns[c] = 1;
        end
        part_count[k]--;
        dry = '0;
      end
      for (int c = 0; c < NUM_CLASS; c++)
        if (part_count[c] == 0) dry[c] = 1;

      // Registers in force while the grant may have been decided, in TXRSP cycles
      tx = t - env.mesh.latency;
      cfg_first = 0;
      cfg_last = 0;
      foreach (cfgs[j]) begin
        if (cfgs[j].cycle <= tx - ARB_SLACK - 2) cfg_first = j;
        if (cfgs[j].cycle <= tx + 2) cfg_last = j;
      end
      pool_shut = k == NUM_CLASS - 1 && busy >= POOL;
      ambiguous = cfg_first != cfg_last || maybe != 0 || pool_shut;
      if (ambiguous) open_grants++;

      // Classes that some reading allows, to tell how far the grant was decided
      classes_allowed = 0;
      for (int g = 0; g < NUM_CLASS; g++) begin
        logic [3:0] with_g = sure_seen | (4'b1 << g);
        wrr_expand(states, cfgs, cfg_first, cfg_last, with_g, maybe_seen & ~with_g,
                   g == NUM_CLASS - 1 && busy >= POOL, g);
        if (wrr_next.size() != 0) classes_allowed++;
      end
      if (classes_allowed == 1) decided++;
      wrr_expand(states, cfgs, cfg_first, cfg_last, sure, maybe, pool_shut, k);
      if (wrr_next.size() == 0) begin
        string seen = "";
        int shown = 0;
        foreach (states[key]) begin
          wrr_state_t x = wrr_state_t'(key[$bits(wrr_state_t)-1:0]);
          if (shown < 4)
            seen = {seen, $sformatf(" [current %0d run %0d ages %0d %0d %0d %0d]", x.cur, x.run, x.age[0], x.age[1],
                                    x.age[2], x.age[3])};
          shown++;
        end
        show_events(ev, i);
        for (int r = 0; r < NUM_RN; r++)
          for (int c = 0; c < NUM_CLASS; c++)
            foreach (acks[r][c][j])
              $display("retry_class_regs_mid_flood: waiting at the grant: requester %0d class %0d partition %0d since cycle %0d",
                       r, c, acks[r][c][j].part, acks[r][c][j].cycle - env.mesh.latency);
        foreach (cfgs[j])
          $display("retry_class_regs_mid_flood: CLASS_WEIGHT 0x%04h CLASS_AGE_LIMIT %0d from cycle %0d", cfgs[j].weight,
                   cfgs[j].limit, cfgs[j].cycle);
        tb_ctx::fail($sformatf("class order: PCrdGrant of class %0d to requester %0d on TXRSP in cycle %0d is not one the weighted round robin and aging allow (classes offering 0x%0h, maybe 0x%0h, CLASS_WEIGHT 0x%04h, CLASS_AGE_LIMIT %0d), from %0d states:%s",
                               k, ev[i].rn, tx, sure, maybe, cfgs[cfg_last].weight, cfgs[cfg_last].limit,
                               states.size(), seen));
        return;
      end
      if (wrr_next.size() > WRR_STATES_MAX) begin
        show_events(ev, i);
        tb_ctx::fail($sformatf("class order: %0d arbiter states after the grant in cycle %0d, too many to decide",
                               wrr_next.size(), tx));
        return;
      end
      states = wrr_next;
      if (states.size() > states_max) states_max = states.size();
      checked++;
    end
  endfunction

  task t_retry_class_regs_mid_flood();
    localparam int PART = 7;
    localparam int OPEN_LO = 8;
    localparam int OPEN_HI = 11;
    localparam int STEPS = 7;
    logic [15:0] weights[STEPS] = '{16'h4321, 16'h0000, 16'hf102, 16'h0f00, 16'h1234, 16'h0305, 16'h2222};
    int limits[STEPS] = '{8, 0, 3, 0, 1, 2, 0};
    class_cfg_t cfgs[$];
    class_cfg_t cfg;
    longint checked, open_grants, decided, turn_checked, turn_open;
    int states_max;
    apb_write(REG_QUOTA_MAX + 4 * PART, 6);
    tb_retry_check::capped[PART] = 1;
    mem_latency(20, 40);
    pool_open_grants = 0;
    tb_retry_check::log.delete();
    tb_retry_check::log_on = 1;
    id_sent.delete();
    id_part.delete();
    foreach (id_held[p]) id_held[p].delete();
    busy_on = 1;
    fork
      busy_sampler();
    join_none
    cfg.cycle = 0;
    cfg.weight = 16'h1111;
    cfg.limit = 16;
    cfgs.push_back(cfg);

    // Every requester keeps up to eight reads of each class, requesters 0 to 15 in partition
    // PART and the others in the open partitions
    traffic_reads_fresh(NUM_CLASS * RETRY_DEPTH, 4'b1111, PART, PART);
    for (int r = NUM_RN / 2; r < NUM_RN; r++) begin
      env.rn[r].tr.part_lo = OPEN_LO;
      env.rn[r].tr.part_hi = OPEN_HI;
    end
    for (int i = 0; i < STEPS; i++) begin
      cycles(1500);
      for (int c = 0; c < NUM_CLASS; c++)
        `TB_ASSERT($sformatf("class %0d retries wait before write %0d", c, i), waiting_retries(c) > 0)
      apb_write(REG_CLASS_WEIGHT, 32'(weights[i]));
      cfg.cycle = tb_ctx::cycle;
      cfg.weight = weights[i];
      cfgs.push_back(cfg);
      cycles(tb_rng::below(64));
      apb_write(REG_CLASS_AGE_LIMIT, limits[i]);
      cfg.cycle = tb_ctx::cycle;
      cfg.limit = 8'(limits[i]);
      cfgs.push_back(cfg);
    end
    cycles(1500);
    env.traffic(0);
    wait_idle();
    cycles(ID_LAG + 2);
    busy_on = 0;
    tb_retry_check::log_on = 0;

    check_class_order(cfgs, PART, checked, open_grants, decided, states_max, turn_checked, turn_open);
    $display("retry_class_regs_mid_flood %s: %0d grants replayed, %0d of them with more than one reading (near a register write, a change of the offering classes or while the shared pool may be full), %0d with one class alone allowed, at most %0d arbiter states, %0d decided while the shared pool was surely open",
             tb_ctx::variant, checked, open_grants, decided, states_max, pool_open_grants);
    $display("retry_class_regs_mid_flood %s: %0d grants of capped partition %0d checked against its turn, %0d of them with more than one class possible",
             tb_ctx::variant, turn_checked, PART, turn_open);
    for (int c = 0; c < NUM_CLASS; c++) begin
      `TB_ASSERT($sformatf("class %0d had retries", c), env.sb.retries[c] > 0)
      `TB_CHECK($sformatf("class %0d PCrdGrants equal RetryAcks", c), env.sb.retries[c], env.sb.grants[c])
      `TB_CHECK($sformatf("class %0d retries left waiting", c), 0, waiting_retries(c))
    end
    check_known("single-reading", $sformatf("%0d of %0d grants replayed had more than one reading, so most grants were not decided with a single reading",
                                            open_grants, checked), checked > 2 * open_grants);
    `TB_ASSERT("grants of the capped partition were checked against its turn", turn_checked > 100)
    `TB_ASSERT("most turns were decided with a single reading", turn_checked > 2 * turn_open)
  endtask

  // ------------------------------------------------------------------
  // Memory debt. A tenant partition with a maximum rate of 1/1024 lines per cycle thrashes one
  // full filter set with ReadUnique, so back-invalidation waits on its heads and charges it
  // into debt, while a protected partition reads the same lines.

  localparam int DEBT_TENANT = 1;
  localparam int DEBT_RATE = 64;
  localparam int DEBT_DEPTH = 1;
  localparam longint DEBT_LINE = 64'd1 << 16;
  localparam int DEBT_SLACK = 16;

  // Latency bound of a protected read with n requests ahead of it on its line.
  //   T_mem   150   memory latency of the models in this test (no bandwidth cap)
  //   T_fixed  64   ingress, lookup, a snoop round trip on the 4-cycle mesh, data and CompAck
  //   T_slot  214   a level 1 request waits at most one memory request lifetime
  //                 (T_mem + T_fixed) for a slot, because level 1 goes first and fewer level 1
  //                 requests than the 45 slots can wait (8 back-invalidation writes, 8 heads
  //                 they wait on, and one inheriting head for each of the 16 protected reads)
  //   T_req   428   one request on the line, its memory read at level 1 (T_fixed + T_slot + T_mem)
  //   T_binv  856   a back-invalidation: the head it waits on (T_req), then its victim write
  //                 (T_slot + T_mem + T_fixed)
  // Each request on the line, the protected read included, lives at most T_req + T_binv,
  // because it parks at most once on a back-invalidation of its own line. A lookup that needs
  // a slot while all 8 are busy waits for one to retire, and the 48 requests of the test can
  // fill the slots at most 6 times over, so the chain adds 6 * T_binv once.
  //   bound(n) = (n + 1) * (T_req + T_binv) + 6 * T_binv
  localparam int DEBT_MEM_LATENCY = 150;
  localparam int DEBT_FIXED = 64;
  localparam int DEBT_T_SLOT = DEBT_MEM_LATENCY + DEBT_FIXED;
  localparam int DEBT_T_REQ = DEBT_FIXED + DEBT_T_SLOT + DEBT_MEM_LATENCY;
  localparam int DEBT_T_BINV = DEBT_T_REQ + DEBT_T_SLOT + DEBT_MEM_LATENCY + DEBT_FIXED;

  function int debt_read_bound(int ahead);
    return (ahead + 1) * (DEBT_T_REQ + DEBT_T_BINV) + 6 * DEBT_T_BINV;
  endfunction

  // The registers show no bucket level, so we rebuild the tenant's maximum bucket from its
  // monitor counts. Its minimum bucket has no refill, so it stays negative after the first
  // charge. Charges fall somewhere between two snapshots, so each snapshot keeps a lowest and a
  // highest possible level, and the span ending there is surely in debt when even the highest
  // level stays below zero, and possibly in debt when the lowest level can dip below zero.
  typedef struct {
    longint cycle;
    longint charges;
    longint lo;
    longint hi;
    bit sure;
    bit maybe;
  } debt_sample_t;
  debt_sample_t debt_samples[$];
  bit debt_sampling;

  function void debt_add_sample(longint cycle, longint count);
    debt_sample_t s;
    debt_sample_t last;
    longint k, refill;
    s.cycle = cycle;
    s.charges = count;
    if (debt_samples.size() == 0) begin
      s.lo = DEBT_DEPTH * DEBT_LINE;
      s.hi = s.lo;
      s.sure = 0;
      s.maybe = 0;
      debt_samples.push_back(s);
      return;
    end
    last = debt_samples[$];
    k = (count - last.charges) * DEBT_LINE;
    refill = (cycle - last.cycle) * DEBT_RATE;
    s.sure = last.charges > debt_samples[0].charges && last.hi + refill < 0;
    s.maybe = count > debt_samples[0].charges && last.lo - k < 0;
    s.hi = last.hi - k + refill;
    if (s.hi > DEBT_DEPTH * DEBT_LINE) s.hi = DEBT_DEPTH * DEBT_LINE;
    s.lo = last.lo + refill;
    if (s.lo > DEBT_DEPTH * DEBT_LINE) s.lo = DEBT_DEPTH * DEBT_LINE;
    s.lo -= k;
    if (s.lo < -250 * DEBT_LINE)
      tb_ctx::fail("debt model: the tenant's bucket may have reached its floor of -256 lines, where charges are dropped");
    debt_samples.push_back(s);
    tb_retry_check::set_debt(DEBT_TENANT, s.maybe || s.lo < 0);
  endfunction

  // Whether every cycle from t1 to t2 lies in a span surely in debt
  function bit debt_sure_over(longint t1, longint t2);
    bit covered = 0;
    for (int i = 1; i < debt_samples.size(); i++) begin
      if (debt_samples[i].cycle < t1) continue;
      if (debt_samples[i-1].cycle >= t2) break;
      if (!debt_samples[i].sure) return 0;
      covered = 1;
    end
    return covered && debt_samples[$].cycle >= t2;
  endfunction

  task debt_sampler();
    logic [31:0] reads, writes;
    longint at;
    while (debt_sampling) begin
      apb_write(REG_MON_CONTROL, MON_SNAPSHOT);
      at = tb_ctx::cycle;
      apb_read(REG_MON_READS + 4 * DEBT_TENANT, reads);
      apb_read(REG_MON_WRITES + 4 * DEBT_TENANT, writes);
      debt_add_sample(at, longint'(reads) + longint'(writes));
    end
  endtask

  typedef struct {
    int rn;
    line_t line;
    longint start;
    longint done;
    int ahead;
    bit retried;
  } watched_t;
  watched_t protected_reads[$];
  watched_t tenant_sends[$];

  // Requests of other requesters on the line that may already be in its chain
  function int requests_ahead(int rn, line_t line);
    int n = 0;
    for (int r = 0; r < NUM_RN; r++)
      if (r != rn)
        foreach (env.rn[r].ot[t])
          if (pa_line(env.rn[r].ot[t].req.addr) == line && env.rn[r].ot[t].phase == tb_rn::PH_SENT) n++;
    return n;
  endfunction

  // Follow the reads of requesters 0 and 1 and the first sends of the tenant's requesters
  task debt_watch(int window, int tenant_hi);
    int open[NUM_RN][int];
    for (int n = 0; n < window; n++) begin
      @(negedge vif.clk);
      for (int r = 0; r <= tenant_hi; r++) begin
        int gone[$];
        bit tenant = r >= 2;
        foreach (env.rn[r].ot[t]) begin
          tb_rn::ot_t o = env.rn[r].ot[t];
          if (!open[r].exists(t)) begin
            watched_t w;
            w.rn = r;
            w.line = pa_line(o.req.addr);
            w.start = tb_ctx::cycle;
            w.done = -1;
            w.retried = 0;
            w.ahead = tenant ? 0 : requests_ahead(r, w.line);
            if (tenant && !o.req.allow_retry) continue;
            if (!tenant && req_kind(o.req.opcode) != KIND_READ) continue;
            if (tenant) begin
              open[r][t] = tenant_sends.size();
              tenant_sends.push_back(w);
            end else begin
              open[r][t] = protected_reads.size();
              protected_reads.push_back(w);
            end
          end else if (o.phase == tb_rn::PH_RETRIED) begin
            if (tenant) tenant_sends[open[r][t]].retried = 1;
            else protected_reads[open[r][t]].retried = 1;
          end
        end
        foreach (open[r][t]) if (!env.rn[r].ot.exists(t)) gone.push_back(t);
        foreach (gone[i]) begin
          if (tenant) tenant_sends[open[r][gone[i]]].done = tb_ctx::cycle;
          else protected_reads[open[r][gone[i]]].done = tb_ctx::cycle;
          open[r].delete(gone[i]);
        end
      end
    end
  endtask

  task t_debt_hold_same_line();
    localparam int WINDOW = 20000;
    localparam int TENANT_HI = 9;
    longint unsigned set_base = 12'h1d3;
    longint worst_latency = 0;
    real worst_share = 0.0;
    int measured = 0, chained = 0, late = 0, retried_protected = 0;
    int checked_sends = 0, accepted_in_debt = 0, checked_grants = 0, grants_in_debt = 0, tenant_grants = 0;
    longint debt_cycles = 0, deepest = 0;
    string first_late = "", first_accepted = "", first_grant = "";
    apb_write(REG_QUOTA_MIN + 4 * 0, 16);
    apb_write(REG_MEM_SLOTS, 45);
    apb_write(REG_BUCKET_MIN_RATE + 4 * 0, MIN_RATE_30_PERCENT);
    apb_write(REG_BUCKET_MIN_RATE + 4 * DEBT_TENANT, 0);
    apb_write(REG_BUCKET_MAX_RATE + 4 * DEBT_TENANT, DEBT_RATE);
    apb_write(REG_BUCKET_DEPTH + 4 * DEBT_TENANT, DEBT_DEPTH << 8);
    mem_measure(0.0, DEBT_MEM_LATENCY);
    tb_retry_check::log.delete();
    tb_retry_check::log_on = 1;
    debt_samples.delete();
    protected_reads.delete();
    tenant_sends.delete();

    // Protected requesters 0 and 1 read the 64 lines that the tenant's eight requesters share
    for (int r = 0; r <= TENANT_HI; r++) begin
      tb_traffic t = env.rn[r].tr;
      t.enable = 1;
      t.budget = -1;
      t.max_out = r < 2 ? 8 : 4;
      t.class_mask = r < 2 ? 4'b0011 : 4'b0001;
      t.part_lo = r < 2 ? 0 : DEBT_TENANT;
      t.part_hi = t.part_lo;
      t.small_read_percent = 0;
      t.w_read_no_snp = 0;
      t.w_upgrade = 0;
      t.w_write_back = 0;
      t.w_write_clean = 0;
      t.w_to_uce = 0;
      t.w_read_unique = r < 2 ? 0 : 1;
      t.w_read_once = r < 2 ? 1 : 0;
      t.w_read_clean = r < 2 ? 1 : 0;
      t.w_read_not_shared_dirty = r < 2 ? 1 : 0;
      t.w_read_shared = r < 2 ? 4 : 0;
      t.w_store = r < 2 ? 0 : 4;
      t.w_evict = r < 2 ? 1 : 0;
      t.w_drop = r < 2 ? 1 : 0;
      if (r < 2) pool_in_set(t, set_base, 64);
      else pool_in_set(t, set_base + (r - 2) * 8 * SF_SETS, 8);
    end

    debt_sampling = 1;
    fork
      debt_sampler();
      begin
        debt_watch(WINDOW, TENANT_HI);
        debt_sampling = 0;
      end
    join
    env.traffic(0);

    // The tenant's debt would keep its last retries waiting for a long time at its own rate
    apb_write(REG_BUCKET_MAX_RATE + 4 * DEBT_TENANT, 16'hffff);
    wait_idle();
    tb_retry_check::log_on = 0;

    // Debt seen by the model
    for (int i = 1; i < debt_samples.size(); i++) begin
      if (debt_samples[i].sure) debt_cycles += debt_samples[i].cycle - debt_samples[i-1].cycle;
      if (-debt_samples[i].lo > deepest) deepest = -debt_samples[i].lo;
    end

    // Protected reads against the bound
    foreach (protected_reads[i]) begin
      watched_t w = protected_reads[i];
      longint latency;
      if (w.retried) retried_protected++;
      if (w.done < 0 || w.retried) continue;
      latency = w.done - w.start;
      measured++;
      if (w.ahead > 0) chained++;
      if (latency > worst_latency) worst_latency = latency;
      if (real'(latency) / real'(debt_read_bound(w.ahead)) > worst_share)
        worst_share = real'(latency) / real'(debt_read_bound(w.ahead));
      if (latency > debt_read_bound(w.ahead)) begin
        if (late == 0)
          first_late = $sformatf("requester %0d read of line 0x%0h sent in cycle %0d took %0d cycles with %0d requests ahead (bound %0d)",
                                 w.rn, w.line, w.start, latency, w.ahead, debt_read_bound(w.ahead));
        late++;
      end
    end

    // New tenant requests sent while surely in debt are retried
    foreach (tenant_sends[i]) begin
      watched_t w = tenant_sends[i];
      if (!debt_sure_over(w.start - DEBT_SLACK, w.start + env.mesh.latency + 4 * DEBT_SLACK)) continue;
      checked_sends++;
      if (w.retried) continue;
      if (accepted_in_debt == 0)
        first_accepted = $sformatf("tenant requester %0d read of line 0x%0h sent in cycle %0d was accepted",
                                   w.rn, w.line, w.start);
      accepted_in_debt++;
    end

    // No credit of the tenant's partition while it is surely in debt
    foreach (tb_retry_check::log[i]) begin
      tb_retry_check::event_t e = tb_retry_check::log[i];
      longint tx = e.cycle - env.mesh.latency;
      if (!e.grant || e.part != DEBT_TENANT) continue;
      tenant_grants++;
      if (tx > debt_samples[$].cycle) continue;
      checked_grants++;
      if (debt_sure_over(tx - DEBT_SLACK, tx)) begin
        if (grants_in_debt == 0)
          first_grant = $sformatf("PCrdGrant of class %0d to requester %0d on TXRSP in cycle %0d", e.cls, e.rn, tx);
        grants_in_debt++;
      end
    end

    $display("FIGURE debt_hold_same_line %s: protected reads %0d cycles at worst, %0.2f of their bound at worst, over %0d reads (%0d behind requests of the line)",
             tb_ctx::variant, worst_latency, worst_share, measured, chained);
    $display("debt_hold_same_line %s: tenant surely in debt for %0d of %0d cycles, %0.1f lines deep at most, %0d of its new requests sent in debt (%0d accepted), %0d of its %0d credits checked (%0d granted in debt), %0d protected reads beyond their bound",
             tb_ctx::variant, debt_cycles, WINDOW, real'(deepest) / real'(DEBT_LINE), checked_sends, accepted_in_debt,
             checked_grants, tenant_grants, grants_in_debt, late);
    `TB_CHECK("protected reads retried", 0, retried_protected)
    `TB_ASSERT("protected reads were measured behind requests of their line", chained > 0)
    `TB_ASSERT("the tenant fell into debt", debt_cycles > 0)
    `TB_ASSERT("tenant requests were sent while it was in debt", checked_sends > 0)
    if (late != 0)
      tb_ctx::fail($sformatf("%0d protected reads waited beyond their bound, the first: %s", late, first_late));
    if (accepted_in_debt != 0)
      tb_ctx::fail($sformatf("%0d new requests of the tenant were accepted while it was in debt, the first: %s",
                             accepted_in_debt, first_accepted));
    if (grants_in_debt != 0)
      tb_ctx::fail($sformatf("%0d credits of the tenant's partition were granted while it was in debt, the first: %s",
                             grants_in_debt, first_grant));
    tb_ctx::checks += 3;
  endtask

  // ------------------------------------------------------------------
  // Freed IDs of a held partition shared between classes. Partition HELD sits at its maximum
  // with class 0 retries from requesters 0 to 3 and class 1 retries from requesters 4 to 7,
  // while requesters 8 to 31 keep class 0 retries waiting for free IDs in partition OPEN. With
  // equal weights the class pick of HELD hands its grants to the two classes in turn.

  localparam int SHARE_SLACK = 16;

  task t_retry_held_two_classes();
    localparam int HELD = 6;
    localparam int OPEN = 7;
    localparam int HELD_MAX = 2;
    localparam int WINDOW = 30000;
    longint acks[NUM_RN][$];
    longint held_grants[NUM_CLASS];
    int last_class = -1;
    longint last_cycle = 0;
    longint contested = 0, repeats = 0;
    string first_repeat = "";
    apb_write(REG_QUOTA_MAX + 4 * HELD, HELD_MAX);
    tb_retry_check::capped[HELD] = 1;
    mem_latency(200, 400);
    traffic_reads_fresh(RETRY_DEPTH, 4'b0001, OPEN, OPEN);
    for (int r = 0; r < 8; r++) begin
      env.rn[r].tr.class_mask = r < 4 ? 4'b0001 : 4'b0010;
      env.rn[r].tr.part_lo = HELD;
      env.rn[r].tr.part_hi = HELD;
    end
    tb_retry_check::log.delete();
    tb_retry_check::log_on = 1;
    cycles(WINDOW);
    env.traffic(0);
    wait_idle();
    tb_retry_check::log_on = 0;

    // Replay the grants of HELD. After a grant to one class, the next goes to the other class
    // if that class had a retry of HELD waiting since before the grant.
    for (int c = 0; c < NUM_CLASS; c++) held_grants[c] = 0;
    foreach (tb_retry_check::log[i]) begin
      tb_retry_check::event_t e = tb_retry_check::log[i];
      if (e.part != HELD) continue;
      if (!e.grant) begin
        acks[e.rn].push_back(e.cycle);
        continue;
      end
      if (last_class >= 0) begin
        bit other_waited = 0;
        for (int r = 0; r < 8; r++)
          if ((r < 4 ? 0 : 1) != last_class && acks[r].size() != 0 && acks[r][0] <= last_cycle - SHARE_SLACK)
            other_waited = 1;
        if (other_waited) begin
          contested++;
          if (e.cls == last_class) begin
            if (repeats == 0)
              first_repeat = $sformatf("PCrdGrants of class %0d in partition %0d in cycles %0d and %0d while class %0d had a retry of it waiting",
                                       e.cls, HELD, last_cycle, e.cycle, 1 - e.cls);
            repeats++;
          end
        end
      end
      void'(acks[e.rn].pop_front());
      held_grants[e.cls]++;
      last_class = e.cls;
      last_cycle = e.cycle;
    end

    $display("FIGURE retry_held_two_classes %s: grants of partition %0d, %0d to class 0 and %0d to class 1",
             tb_ctx::variant, HELD, held_grants[0], held_grants[1]);
    $display("retry_held_two_classes %s: %0d of %0d grants of partition %0d made while the other class waited went to the class granted it last",
             tb_ctx::variant, repeats, contested, HELD);
    for (int c = 0; c < 2; c++) begin
      `TB_ASSERT($sformatf("class %0d had retries of partition %0d measured", c, HELD),
                 tb_retry_check::stats[c].count_held > 0)
      `TB_ASSERT($sformatf("class %0d was granted partition %0d", c, HELD), held_grants[c] > 0)
    end
    `TB_ASSERT("class 0 had retries of the open partition measured", tb_retry_check::stats[0].count > 0)
    `TB_ASSERT("grants of the held partition were made while both classes waited", contested > 0)
    if (repeats != 0)
      tb_ctx::fail($sformatf("%0d freed IDs of partition %0d went to the class granted last while the other class waited, the first: %s",
                             repeats, HELD, first_repeat));
    tb_ctx::checks++;
  endtask

  // ------------------------------------------------------------------
  // An older retry in a rarely admissible partition. Requester X keeps one read waiting in
  // partition RARE, held at a maximum of 1, and sends younger reads into partition COMMON,
  // which only waits for free IDs. Requesters 1 to 4 wait only in RARE, and each round starts
  // while all of them have a retry of RARE waiting. X may be granted a
  // younger retry ahead of its oldest only as often as the bypass limit allows, and its retry of
  // RARE must see at most 64 grants of RARE go to other requesters.

  task t_retry_rare_partition_older();
    localparam int RARE = 9;
    localparam int COMMON = 10;
    localparam int X = 16;
    localparam int RARE_LAST = 4;
    localparam int ROUNDS = 12;
    longint start;
    int retried_rounds = 0, bypass_rounds = 0, contested_rounds = 0;
    longint worst_rare = 0, worst_bypass = 0, over_bypass = 0;
    string first_over = "";
    apb_write(REG_QUOTA_MAX + 4 * RARE, 1);
    tb_retry_check::capped[RARE] = 1;
    mem_latency(200, 300);
    traffic_reads_fresh(RETRY_DEPTH, 4'b0001, COMMON, COMMON);
    env.rn[X].tr.enable = 0;
    for (int r = 1; r <= RARE_LAST; r++) begin
      env.rn[r].tr.max_out = 2;
      env.rn[r].tr.part_lo = RARE;
      env.rn[r].tr.part_hi = RARE;
    end
    tb_retry_check::log.delete();
    tb_retry_check::log_on = 1;
    cycles(3000);

    // One round: the read of RARE is retried while X has nothing else waiting, then seven
    // reads of COMMON follow it
    for (int round = 0; round < ROUNDS; round++) begin
      start = tb_ctx::cycle;
      while (env.rn[X].ot.size() != 0 || env.rn[X].cmds.size() != 0) begin
        @(negedge vif.clk);
        if (tb_ctx::cycle - start > 100000) tb_ctx::fail("time-out: requester X did not finish its round");
      end
      start = tb_ctx::cycle;
      while (tb_ctx::cycle - start < 5000) begin
        bit all_wait = 1;
        for (int r = 1; r <= RARE_LAST; r++) if (tb_retry_check::waiting_count(r, 0) == 0) all_wait = 0;
        if (all_wait) break;
        @(negedge vif.clk);
      end
      env.rn[X].cmd_req(REQ_READ_SHARED, env.fresh_k(), 0, RARE);
      start = tb_ctx::cycle;
      while (env.rn[X].cmds.size() != 0 || (env.rn[X].ot.size() != 0 && env.rn[X].retry_queue.size() == 0)) begin
        @(negedge vif.clk);
        if (tb_ctx::cycle - start > 2000) break;
      end
      for (int i = 1; i < RETRY_DEPTH; i++) env.rn[X].cmd_req(REQ_READ_SHARED, env.fresh_k(), 0, COMMON);
    end
    start = tb_ctx::cycle;
    while (env.rn[X].ot.size() != 0 || env.rn[X].cmds.size() != 0) begin
      @(negedge vif.clk);
      if (tb_ctx::cycle - start > 100000) tb_ctx::fail("time-out: requester X did not finish its last round");
    end
    env.traffic(0);
    wait_idle();
    tb_retry_check::log_on = 0;

    // Each retry of RARE by X, from its RetryAck to X's grant of RARE
    foreach (tb_retry_check::log[i]) begin
      tb_retry_check::event_t e = tb_retry_check::log[i];
      longint rare_others = 0, bypass = 0;
      bit closed = 0;
      if (e.grant || e.rn != X || e.part != RARE) continue;
      retried_rounds++;
      for (int j = i + 1; j < tb_retry_check::log.size() && !closed; j++) begin
        tb_retry_check::event_t n = tb_retry_check::log[j];
        if (!n.grant || n.cls != 0) continue;
        if (n.rn == X && n.part == RARE) closed = 1;
        else if (n.rn == X) bypass++;
        else if (n.part == RARE) rare_others++;
      end
      `TB_ASSERT($sformatf("retry of partition %0d by requester %0d in cycle %0d was granted", RARE, X, e.cycle), closed)
      if (rare_others > worst_rare) worst_rare = rare_others;
      if (bypass > worst_bypass) worst_bypass = bypass;
      if (bypass > 0) bypass_rounds++;
      if (rare_others > 0) contested_rounds++;
      if (bypass > tb_retry_check::BYPASS_GRANTS) begin
        if (over_bypass == 0)
          first_over = $sformatf("requester %0d was granted %0d younger retries while its retry of partition %0d from cycle %0d waited",
                                 X, bypass, RARE, e.cycle);
        over_bypass++;
      end
    end

    $display("FIGURE retry_rare_partition_older %s: oldest retry of partition %0d waited %0d grants of it to other requesters at worst (target 64), %0d younger retries granted ahead of it at worst (limit %0d), over %0d retries",
             tb_ctx::variant, RARE, worst_rare, worst_bypass, tb_retry_check::BYPASS_GRANTS, retried_rounds);
    $display("retry_rare_partition_older %s: %0d of %0d rounds had a younger retry granted first, %0d had grants of partition %0d to other requesters first",
             tb_ctx::variant, bypass_rounds, retried_rounds, contested_rounds, RARE);
    `TB_ASSERT("most rounds retried the read of the rare partition", retried_rounds >= ROUNDS / 2)
    `TB_ASSERT("other requesters were granted the rare partition while X waited", contested_rounds > 0)
    if (worst_rare > 64)
      tb_ctx::fail($sformatf("starvation: the oldest retry of requester %0d waited %0d grants of partition %0d to other requesters",
                             X, worst_rare, RARE));
    if (over_bypass != 0)
      tb_ctx::fail($sformatf("%0d retries of partition %0d had more than %0d younger retries granted ahead of them, the first: %s",
                             over_bypass, RARE, tb_retry_check::BYPASS_GRANTS, first_over));
    tb_ctx::checks += 2;
  endtask

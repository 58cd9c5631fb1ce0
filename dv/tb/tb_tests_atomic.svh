// Tests of the far atomics

  // The atomic tests demand the atomic flows whatever the package lists as built, so an atomic
  // answered with an error response fails them.
  function void atomics_on();
    for (int op = REQ_ATOMIC_STORE_ADD; op <= REQ_ATOMIC_COMPARE; op++) cm_set_built(op, 1);
  endfunction

  function req_op_e atomic_op(int i);
    return req_op_e'(REQ_ATOMIC_STORE_ADD + i);
  endfunction

  // Legal sizes: 1 to 8 bytes, and 2 to 32 bytes for AtomicCompare
  function int atomic_size_lo(req_op_e op);
    return op == REQ_ATOMIC_COMPARE ? 1 : 0;
  endfunction

  function int atomic_size_hi(req_op_e op);
    return op == REQ_ATOMIC_COMPARE ? 5 : 3;
  endfunction

  // One atomic by requester r, with the operand value v at the lanes of its offset
  task atomic(int r, req_op_e op, longint unsigned k, int size, int offset, logic [255:0] v, int cls = 0,
              int part = 0, logic [63:0] mask = '1);
    env.rn[r].cmd_req(op, k, cls, part, size, offset, 0, mask, line_data_t'(v) << (8 * offset), 1);
  endtask

  task atomic_random(int r, req_op_e op, longint unsigned k, int size, int offset, int cls = 0, int part = 0);
    atomic(r, op, k, size, offset, {tb_rng::data256()}, cls, part);
  endtask

  // The old value of requester r's latest load, swap or compare, target bytes from bit 0
  function logic [127:0] last_old(int r);
    `TB_ASSERT($sformatf("requester %0d has an atomic result", r), env.rn[r].atomic_old.size() != 0)
    return env.rn[r].atomic_old[$];
  endfunction

  function logic [127:0] width_mask(int bytes);
    return bytes >= 16 ? '1 : (128'h1 << (8 * bytes)) - 1;
  endfunction

  // ------------------------------------------------------------------
  // Operand before and after the line, for a line from memory, from a snooped dirty full line
  // and from a partial snooped line merged with memory

  localparam int LINE_MEMORY = 0;
  localparam int LINE_SNOOP_FULL = 1;
  localparam int LINE_SNOOP_PARTIAL = 2;

  int operand_first;
  int operand_last;

  // Run the queued work to the end and note when the line and the operand reached the home. The
  // home fetches the line without waiting for the operand, so holding back one of them by 300
  // cycles decides the order.
  task atomic_timed(longint unsigned k, int source, int read_latency, bit late, string what);
    line_t line = k_line(k);
    int reads_before = mem_reads_of(line);
    longint read_cycle = -1;
    longint line_cycle;
    env.sb.wdata_cycle = -1;
    env.sb.snp_data_cycle = -1;
    while (!env.idle() || cm_quiet() != 0) begin
      @(negedge vif.clk);
      if (read_cycle < 0 && mem_reads_of(line) > reads_before) read_cycle = tb_ctx::cycle;
      if (tb_ctx::cycle - env.last_progress > env.watchdog_cycles) tb_ctx::fail({what, ": no progress"});
    end
    wait_idle();
    `TB_ASSERT({what, ": the operand reached the home"}, env.sb.wdata_cycle >= 0)
    if (source != LINE_MEMORY) `TB_ASSERT({what, ": snooped data reached the home"}, env.sb.snp_data_cycle >= 0)
    if (source != LINE_SNOOP_FULL) `TB_ASSERT({what, ": the line was read from memory"}, read_cycle >= 0)
    line_cycle = source == LINE_MEMORY ? read_cycle + read_latency :
                 source == LINE_SNOOP_FULL ? env.sb.snp_data_cycle :
                 (read_cycle + read_latency > env.sb.snp_data_cycle ? read_cycle + read_latency : env.sb.snp_data_cycle);
    if (env.sb.wdata_cycle < line_cycle) operand_first++;
    else operand_last++;
    $display("atomic_operand: %s: operand at %0d, line complete at about %0d", what, env.sb.wdata_cycle, line_cycle);
    `TB_CHECK({what, ": operand after the line"}, late, env.sb.wdata_cycle > line_cycle)
  endtask

  function int mem_reads_of(line_t line);
    if (env.axi_build) return env.axi.reads_of.exists(line) ? env.axi.reads_of[line] : 0;
    return env.sub.reads_of.exists(line) ? env.sub.reads_of[line] : 0;
  endfunction

  task t_atomic_operand();
    req_op_e ops[4] = '{REQ_ATOMIC_LOAD_ADD, REQ_ATOMIC_COMPARE, REQ_ATOMIC_STORE_SMAX, REQ_ATOMIC_SWAP};
    int sizes[4] = '{3, 4, 2, 0};
    int offsets[4] = '{40, 16, 4, 63};
    string source_names[3] = '{"memory", "snooped full line", "snooped partial line"};
    longint unsigned k = 60000;
    int n = 0;
    atomics_on();
    operand_first = 0;
    operand_last = 0;
    for (int source = 0; source < 3; source++)
      foreach (ops[i])
        for (int late = 0; late < 2; late++)
          for (int snoop_me = 0; snoop_me < 2; snoop_me++) begin
            int r = n % NUM_RN;
            int holder = snoop_me ? r : (n + 7) % NUM_RN;
            int latency = late ? 10 : 300;
            string what, timing, requester;
            if (source == LINE_MEMORY && snoop_me) continue;
            timing = "at once";
            if (late) timing = "held back";
            requester = "";
            if (snoop_me) requester = ", SnoopMe";
            what = $sformatf("%s from %s, operand %s%s", ops[i].name(), source_names[source], timing, requester);
            if (source == LINE_SNOOP_FULL) make_holder(holder, holder, k, ST_UD);
            if (source == LINE_SNOOP_PARTIAL) make_holder(holder, holder, k, ST_UDP);
            mem_latency(latency, latency);
            // The operand waits 300 cycles, or the snooped line does
            env.rn[r].wr_data_delay = late ? 300 : 0;
            env.rn[holder].snp_resp_delay = late ? 0 : 300;
            if (snoop_me) env.rn[r].snp_resp_delay = late ? 0 : 300;
            atomic_random(r, ops[i], k, sizes[i], offsets[i] & ~((1 << sizes[i]) - 1), n % NUM_CLASS, n % NUM_PART);
            atomic_timed(k, source, latency, late, what);
            env.rn[r].wr_data_delay = 0;
            env.rn[r].snp_resp_delay = 0;
            env.rn[holder].snp_resp_delay = 0;
            if (source != LINE_MEMORY) expect_state(holder, k, ST_I);
            mem_latency(20, 80);
            check_line(k, n + 11);
            k++;
            n++;
          end
    $display("atomic_operand: operand before the line in %0d cases, after it in %0d cases", operand_first,
             operand_last);
    `TB_ASSERT("operands reached the home both before and after their line", operand_first > 0 && operand_last > 0)
  endtask

  // ------------------------------------------------------------------
  // Every core adds 1 to one counter M times. Each returned old value is distinct, and the
  // counter ends at exactly N * M. Every atomic of the test has a good line and operand, so
  // ATOMIC_COUNT grows by one for each atomic that completes.

  localparam int COUNTER_ADDS = 6;

  // ATOMIC_COUNT and the atomics completed at the requesters, both since the test began
  task check_atomic_count(logic [31:0] count_before, longint done_before);
    logic [31:0] count;
    longint done;
    done = 0;
    apb_read(REG_ATOMIC_COUNT, count);
    for (int r = 0; r < NUM_RN; r++) done += env.rn[r].atomics_done;
    $display("atomic_counter: ATOMIC_COUNT grew by %0d, %0d atomics completed", count - count_before,
             done - done_before);
    `TB_CHECK("ATOMIC_COUNT against the atomics completed", done - done_before, longint'(count - count_before))
  endtask

  task t_atomic_counter();
    longint unsigned k = 61000;
    int offset = 40;
    int total = NUM_RN * COUNTER_ADDS;
    bit seen[longint];
    logic [127:0] value;
    logic [31:0] count_before;
    longint done_before = 0;
    atomics_on();
    mem_latency(20, 60);
    apb_read(REG_ATOMIC_COUNT, count_before);
    for (int r = 0; r < NUM_RN; r++) done_before += env.rn[r].atomics_done;

    // Start the counter at zero, with a sharer holding the line
    env.rn[3].cmd_req(REQ_READ_SHARED, k);
    wait_idle();
    atomic(0, REQ_ATOMIC_SWAP, k, 3, offset, 256'h0);
    wait_idle();
    for (int r = 0; r < NUM_RN; r++) env.rn[r].atomic_old.delete();

    for (int r = 0; r < NUM_RN; r++)
      for (int i = 0; i < COUNTER_ADDS; i++) atomic(r, REQ_ATOMIC_LOAD_ADD, k, 3, offset, 256'h1, r % NUM_CLASS, r % NUM_PART);
    wait_idle();

    for (int r = 0; r < NUM_RN; r++) begin
      `TB_CHECK($sformatf("requester %0d counter results", r), COUNTER_ADDS, env.rn[r].atomic_old.size())
      foreach (env.rn[r].atomic_old[i]) begin
        longint old = longint'(env.rn[r].atomic_old[i][63:0]);
        `TB_ASSERT($sformatf("requester %0d got old value %0d, inside 0 to %0d", r, old, total - 1),
                   old >= 0 && old < total)
        `TB_ASSERT($sformatf("requester %0d got old value %0d, which another add returned too", r, old),
                   !seen.exists(old))
        seen[old] = 1;
      end
    end
    `TB_CHECK("distinct old values returned", total, seen.size())

    // Read the counter back through the fabric, with an add of zero and with plain reads
    atomic(9, REQ_ATOMIC_LOAD_ADD, k, 3, offset, 256'h0);
    wait_idle();
    value = last_old(9);
    `TB_CHECK("counter after every add", total, value[63:0])
    check_line(k, 12);
    $display("atomic_counter: %0d cores, %0d adds each, counter %0d", NUM_RN, COUNTER_ADDS, value[63:0]);
    check_atomic_count(count_before, done_before);

    // Two counters of different widths in one line, next to a byte that compares and swaps, with
    // AtomicStore and AtomicLoad adds mixed. No operation may disturb its neighbours' bytes.
    k++;
    atomic(0, REQ_ATOMIC_SWAP, k, 3, 40, 256'h0);
    atomic(0, REQ_ATOMIC_SWAP, k, 2, 4, 256'h0);
    atomic(0, REQ_ATOMIC_SWAP, k, 0, 8, 256'h0);
    wait_idle();
    for (int r = 0; r < NUM_RN; r++)
      for (int i = 0; i < COUNTER_ADDS; i++)
        case ((r + i) % 3)
          0: atomic(r, r % 2 ? REQ_ATOMIC_STORE_ADD : REQ_ATOMIC_LOAD_ADD, k, 3, 40, 256'h1, r % NUM_CLASS);
          1: atomic(r, r % 2 ? REQ_ATOMIC_STORE_ADD : REQ_ATOMIC_LOAD_ADD, k, 2, 4, 256'h3, r % NUM_CLASS);
          default: atomic(r, REQ_ATOMIC_COMPARE, k, 1, 8, 256'h5500, r % NUM_CLASS);
        endcase
    wait_idle();
    begin
      int adds8 = 0, adds4 = 0;
      for (int r = 0; r < NUM_RN; r++)
        for (int i = 0; i < COUNTER_ADDS; i++) begin
          if ((r + i) % 3 == 0) adds8++;
          if ((r + i) % 3 == 1) adds4++;
        end
      atomic(9, REQ_ATOMIC_LOAD_ADD, k, 3, 40, 256'h0);
      wait_idle();
      value = last_old(9);
      `TB_CHECK("8-byte counter beside the others", adds8, value[63:0])
      atomic(9, REQ_ATOMIC_LOAD_ADD, k, 2, 4, 256'h0);
      wait_idle();
      value = last_old(9);
      `TB_CHECK("4-byte counter beside the others", 3 * adds4, value[31:0])
      // Byte 8 went from 00 to 55 on the first compare and stayed there
      atomic(9, REQ_ATOMIC_LOAD_ADD, k, 0, 8, 256'h0);
      wait_idle();
      value = last_old(9);
      `TB_CHECK("compared byte beside the counters", 8'h55, value[7:0])
      check_line(k, 13);
      $display("atomic_counter: mixed line, %0d 8-byte adds, %0d 4-byte adds, %0d compares", adds8, adds4,
               NUM_RN * COUNTER_ADDS - adds8 - adds4);
    end
    check_atomic_count(count_before, done_before);
  endtask

  // ------------------------------------------------------------------
  // An atomic to a line that an owner holds, while the owner's own request reaches RXREQ in the
  // same cycle or within two cycles, in both orders. The owner either writes its UD line back, or
  // has dropped a clean unique line and reads it again with ReadUnique (a requester holds no copy
  // when it reads, and the filter records a dropped UC owner exactly as a UD one).

  task t_atomic_vs_owner_same_cycle();
    req_op_e ops[4] = '{REQ_ATOMIC_LOAD_ADD, REQ_ATOMIC_STORE_EOR, REQ_ATOMIC_COMPARE, REQ_ATOMIC_SWAP};
    int sizes[4] = '{3, 2, 4, 1};
    int skews[6] = '{-3, -2, 0, 0, 2, 3};
    longint unsigned k = 62000;
    int n = 0;
    int firsts = 0;
    int seconds = 0;
    atomics_on();
    mem_latency(20, 80);
    for (int phase = 0; phase < 2; phase++)
      foreach (ops[i])
        foreach (skews[s]) begin
          // Same-cycle sends go to RXREQ in requester order, so the lower index is first
          bit swapped = s == 3;
          int owner = swapped ? 20 + n % 8 : 4 + n % 8;
          int r = swapped ? 4 + n % 8 : 20 + n % 8;
          longint crossed = env.rn[owner].copyback_crossed;
          bit atomic_first;
          req_op_e own_op = phase == 0 ? REQ_WRITE_BACK_FULL : REQ_READ_UNIQUE;
          if (phase == 0) make_holder(owner, owner, k, ST_UD);
          else begin
            make_holder(owner, owner, k, ST_UC);
            env.rn[owner].cmd_simple(tb_rn::CMD_DROP, k);
            wait_idle();
          end

          // A skew of d sends the owner's request d cycles after the atomic. A delay command of
          // n cycles holds the next command n + 1 cycles.
          if (skews[s] > 0) env.rn[owner].cmd_simple(tb_rn::CMD_DELAY, k, '1, skews[s] - 1);
          if (skews[s] < 0) env.rn[r].cmd_simple(tb_rn::CMD_DELAY, k, '1, -skews[s] - 1);
          env.rn[owner].cmd_req(own_op, k, n % NUM_CLASS, n % NUM_PART);
          atomic_random(r, ops[i], k, sizes[i], 16 & ~((1 << sizes[i]) - 1), (n + 1) % NUM_CLASS, n % NUM_PART);
          wait_idle();

          `TB_CHECK($sformatf("phase %0d skew %0d: sends %0d cycles apart", phase, skews[s], skews[s]),
                    skews[s], env.rn[owner].last_issue_cycle - env.rn[r].last_issue_cycle)
          atomic_first = env.rn[r].last_issue_cycle < env.rn[owner].last_issue_cycle ||
                         (env.rn[r].last_issue_cycle == env.rn[owner].last_issue_cycle && r < owner);
          if (atomic_first) firsts++;
          else seconds++;
          if (phase == 0) begin
            // Atomic first: the owner answers SnpUnique with its dirty line while its copyback
            // waits, and the CopyBackWrData then carries I. Copyback first: no snoop reaches it.
            `TB_CHECK($sformatf("%s %s the owner's WriteBackFull: snoop crossed the copyback", ops[i].name(),
                                atomic_first ? "ahead of" : "behind"), atomic_first,
                      env.rn[owner].copyback_crossed - crossed)
            expect_state(owner, k, ST_I);
          end else begin
            // Atomic first: the owner reads the atomic's result afterwards and keeps it.
            // ReadUnique first: the atomic snoops the new owner and takes the line.
            expect_state(owner, k, atomic_first ? ST_UC : ST_I);
          end
          flush_line(k);
          check_line(k, n + 13);
          k++;
          n++;
        end
    $display("atomic_vs_owner_same_cycle: atomic ahead of the owner's request in %0d runs, behind it in %0d",
             firsts, seconds);
    `TB_ASSERT("both orders on RXREQ were run", firsts > 0 && seconds > 0)
  endtask

  // ------------------------------------------------------------------
  // Every opcode, size and offset; edge operands; compare success and failure; SnoopMe

  // Edge values of a width: zero, one, the largest positive, the most negative, all ones
  function logic [63:0] edge_value(int which, int bytes);
    logic [63:0] width = bytes == 8 ? '1 : (64'h1 << (8 * bytes)) - 1;
    case (which)
      0: return 64'h0;
      1: return 64'h1;
      2: return width >> 1;
      3: return (width >> 1) + 1;
      default: return width;
    endcase
  endfunction

  localparam int EDGES = 5;

  task t_atomic_fields();
    longint unsigned k = 63000;
    int n = 0;
    atomics_on();
    mem_latency(20, 60);

    // Every opcode and legal size at three offsets (first, in beat 1, last), and one opcode of
    // each kind at every aligned offset, 32 lines at a time
    for (int i = 0; i < 18; i++) begin
      req_op_e op = atomic_op(i);
      bit every = op inside {REQ_ATOMIC_LOAD_ADD, REQ_ATOMIC_STORE_SMIN, REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE};
      for (int size = atomic_size_lo(op); size <= atomic_size_hi(op); size++) begin
        int bytes = 1 << size;
        int offsets[$] = '{0, (40 + 8 * i) & 63 & ~(bytes - 1), 64 - bytes};
        if (every) begin
          offsets.delete();
          for (int o = 0; o < 64; o += bytes) offsets.push_back(o);
        end
        foreach (offsets[o]) begin
          atomic_random(n % NUM_RN, op, k, size, offsets[o], n % NUM_CLASS, (5 * n) % NUM_PART);
          k++;
          n++;
          if (n % NUM_RN == 0) wait_idle();
        end
      end
    end
    wait_idle();
    for (longint unsigned j = 63000; j < k; j += 29) check_line(j, int'(j));

    // Edge operands against edge memory values, each op followed by a swap that returns its result
    for (int size = 0; size <= 3; size++) begin
      int bytes = 1 << size;
      for (int alu = 0; alu < 8; alu++) begin
        int r = (alu + 8 * size) % NUM_RN;
        longint unsigned line_k = k + longint'(r);
        int offset = (alu * 8 + 4 * size) & 63 & ~(bytes - 1);
        for (int m = 0; m < EDGES; m++)
          for (int v = 0; v < EDGES; v++) begin
            req_op_e op = req_op_e'((v % 2 ? REQ_ATOMIC_STORE_ADD : REQ_ATOMIC_LOAD_ADD) + alu);
            atomic(r, REQ_ATOMIC_SWAP, line_k, size, offset, {192'h0, edge_value(m, bytes)});
            atomic(r, op, line_k, size, offset, {192'h0, edge_value(v, bytes)}, v % NUM_CLASS, m);
          end
        atomic(r, REQ_ATOMIC_SWAP, line_k, size, offset, 256'h0);
      end
      wait_idle();
      k += NUM_RN;
    end

    // Equal operands: the memory value itself, for every ALU operation
    for (int alu = 0; alu < 8; alu++) begin
      logic [63:0] v = 64'h8000_0000_7fff_ff01;
      atomic(alu, REQ_ATOMIC_SWAP, k + alu, 3, 8, {192'h0, v});
      atomic(alu, req_op_e'(REQ_ATOMIC_LOAD_ADD + alu), k + alu, 3, 8, {192'h0, v});
      atomic(alu, REQ_ATOMIC_SWAP, k + alu, 3, 8, 256'h0);
    end
    wait_idle();
    for (int alu = 0; alu < 8; alu++) check_line(k + alu, alu + 9);
    k += 8;

    // A byte of the operand window with BE clear counts as zero
    atomic(1, REQ_ATOMIC_SWAP, k, 3, 16, {192'h0, 64'h1111_1111_1111_1111});
    atomic(1, REQ_ATOMIC_LOAD_ADD, k, 3, 16, {192'h0, 64'h2222_2222_2222_2222}, 0, 0, ~64'h0000_0000_0030_0000);
    atomic(1, REQ_ATOMIC_SWAP, k, 3, 16, 256'h0);
    wait_idle();
    `TB_CHECK_DATA("add with bytes 20 and 21 of the operand disabled", 128'h3333_1111_3333_3333, last_old(1))
    atomic(2, REQ_ATOMIC_COMPARE, k, 3, 16, {192'h0, 64'haabb_ccdd_0000_0000}, 0, 0, ~64'h0000_0000_0030_0000);
    atomic(2, REQ_ATOMIC_LOAD_ADD, k, 2, 16, 256'h0);
    wait_idle();
    `TB_CHECK_DATA("compare with bytes 20 and 21 of the swap value disabled", 128'haabb_0000, last_old(2))
    check_line(k, 3);
    k++;

    // Compare of every size at the first and last offset: failure, success, then failure again
    for (int size = 1; size <= 5; size++) begin
      int half = (1 << size) / 2;
      int offsets[2] = '{0, 64 - 2 * half};
      foreach (offsets[o]) begin
        int r = (2 * size + o) % NUM_RN;
        logic [127:0] old, swap;
        logic [255:0] operand;
        swap = {tb_rng::data256()};
        swap &= width_mask(half);
        // A random compare value fails and returns the old bytes
        atomic(r, REQ_ATOMIC_COMPARE, k, size, offsets[o], {tb_rng::data256()});
        wait_rn(r);
        old = last_old(r) & width_mask(half);
        operand = (256'(swap) << (8 * half)) | 256'(old);
        atomic(r, REQ_ATOMIC_COMPARE, k, size, offsets[o], operand);
        wait_rn(r);
        `TB_CHECK_DATA($sformatf("compare of %0d bytes at %0d returns the value it matched", half, offsets[o]), old,
                       last_old(r) & width_mask(half))
        atomic(r, REQ_ATOMIC_COMPARE, k, size, offsets[o], operand);
        wait_rn(r);
        if (swap != old)
          `TB_CHECK_DATA($sformatf("compare of %0d bytes at %0d wrote its swap value", half, offsets[o]), swap,
                         last_old(r) & width_mask(half))
        wait_idle();
        check_line(k, r + 5);
        k++;
      end
    end

    // Against every holder, from another requester and from the holder itself with SnoopMe
    for (int h = 0; h < HOLDS; h++)
      for (int self = 0; self < 2; self++) begin
        int q = (n + 7) % NUM_RN;
        int helper = (n + 13) % NUM_RN;
        int r = self ? q : n % NUM_RN;
        req_op_e op = atomic_op(n % 18);
        int size = atomic_size_lo(op) + n % (atomic_size_hi(op) - atomic_size_lo(op) + 1);
        if (self && h == HOLD_NONE) continue;
        set_holders(k, q, helper, h);
        atomic_random(r, op, k, size, (24 * n) & 63 & ~((1 << size) - 1), n % NUM_CLASS, n % NUM_PART);
        wait_idle();
        for (int i = 0; i < NUM_RN; i++) expect_state(i, k, ST_I);
        check_line(k, n + 17);
        k++;
        n++;
      end

    // SnoopMe without a copy: the home snoops R anyway, and R answers that it holds nothing
    for (int h = 0; h < 2; h++) begin
      if (h) make_holder(14, 14, k, ST_UD);
      env.rn[5].snoop_me_next = 1;
      atomic_random(5, REQ_ATOMIC_LOAD_SMIN, k, 3, 56);
      wait_idle();
      expect_state(14, k, ST_I);
      check_line(k, 6);
      k++;
    end

    // An atomic clears the exclusive monitors of other requesters on its line, but not its own
    for (int own = 0; own < 2; own++) begin
      int r = 6;
      env.rn[r].cmd_req(REQ_READ_NO_SNP, k, 0, 0, 6, 0, 1);
      wait_idle();
      `TB_CHECK("monitor after an exclusive ReadNoSnp", longint'(k_line(k)), cm_monitor(r))
      atomic_random(own ? r : 8, REQ_ATOMIC_STORE_SET, k, 2, 36);
      wait_idle();
      env.rn[r].cmd_req(REQ_WRITE_NO_SNP_PTL, k, 1, 1, 6, 0, 1, 64'h00ff_0000_0000_ff00);
      wait_idle();
      `TB_CHECK($sformatf("exclusive WriteNoSnp after an atomic by %s", own ? "the same requester" : "another requester"),
                own ? RESPERR_EXOK : RESPERR_OK, env.rn[r].last_excl)
      check_line(k, 2);
      k++;
    end

    // Retried, then sent on a credit
    atomic_retry_path(k);
  endtask

  // A partition capped at one ID that a slow read holds: the atomic is retried and then sent
  // on its credit with AllowRetry 0
  task atomic_retry_path(longint unsigned k);
    int part = 11;
    int cls = 2;
    longint retries = env.sb.retries[cls];
    longint grants = env.sb.grants[cls];
    make_holder(3, 3, k, ST_UD);
    apb_write(REG_QUOTA_MAX + 4 * part, 1);
    mem_latency(600, 600);
    env.rn[1].cmd_req(REQ_READ_NO_SNP, k + 1, cls, part);
    cycles(40);
    atomic_random(10, REQ_ATOMIC_LOAD_UMIN, k, 2, 12, cls, part);
    wait_idle();
    `TB_ASSERT("the atomic was retried", env.sb.retries[cls] > retries)
    `TB_ASSERT("the atomic was granted a credit", env.sb.grants[cls] > grants)
    apb_write(REG_QUOTA_MAX + 4 * part, 84);
    mem_latency(20, 60);
    check_line(k, 17);
  endtask

  // ------------------------------------------------------------------
  // Illegal size or alignment, operand errors, and a home read error on the line

  task t_atomic_errors();
    int snooped[3] = '{ST_UD, ST_UDP, ST_UC};
    req_op_e bad_ops[12] = '{REQ_ATOMIC_STORE_ADD, REQ_ATOMIC_LOAD_SMAX, REQ_ATOMIC_SWAP, REQ_ATOMIC_SWAP,
                             REQ_ATOMIC_COMPARE, REQ_ATOMIC_COMPARE, REQ_ATOMIC_LOAD_ADD, REQ_ATOMIC_STORE_UMIN,
                             REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE, REQ_ATOMIC_COMPARE, REQ_ATOMIC_LOAD_EOR};
    int bad_sizes[12] = '{4, 5, 6, 7, 0, 6, 2, 3, 1, 4, 5, 1};
    int bad_offsets[12] = '{0, 32, 0, 0, 0, 0, 2, 12, 33, 8, 16, 63};
    req_op_e ops[4] = '{REQ_ATOMIC_LOAD_SET, REQ_ATOMIC_STORE_ADD, REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE};
    int sizes[4] = '{3, 2, 0, 4};
    logic [1:0] beats[3] = '{2'b01, 2'b10, 2'b11};
    longint unsigned k = 64000;
    int n = 0;
    atomics_on();
    mem_latency(20, 60);

    // Illegal size or alignment: the error response of the shape, and ERR_BAD_SIZE in the log
    foreach (bad_ops[i]) begin
      req_flit_t f = raw_req(bad_ops[i], bad_sizes[i], line_pa(k) | pa_t'(bad_offsets[i]));
      f.qos = qos_t'({2'(i % NUM_CLASS), 2'b00});
      env.rn[(3 * i) % NUM_RN].cmd_raw(f);
      wait_idle();
      `TB_CHECK($sformatf("model logs %s size %0d at offset %0d as a bad size", bad_ops[i].name(), bad_sizes[i],
                          bad_offsets[i]), 1 << ERR_BAD_SIZE, cm_log_status())
      check_one_error();
    end
    check_line(k, 4);
    k++;

    // Operand errors on either beat, DERR and NDERR, with the line from memory or a dirty holder.
    // The ALU writes nothing, the line goes to memory as it was, and nothing is logged.
    foreach (ops[i])
      for (int code = 0; code < 2; code++)
        foreach (beats[b])
          for (int dirty = 0; dirty < 2; dirty++) begin
            int r = n % NUM_RN;
            int holder = (n + 9) % NUM_RN;
            int offset = (n % 2 ? 40 : 8) & ~((1 << sizes[i]) - 1);
            if (dirty) make_holder(holder, holder, k, ST_UD);
            env.rn[r].operand_err_beats = beats[b];
            env.rn[r].operand_err_code = code ? RESPERR_NDERR : RESPERR_DERR;
            atomic_random(r, ops[i], k, sizes[i], offset, n % NUM_CLASS, n % NUM_PART);
            wait_idle();
            `TB_CHECK($sformatf("%s with a bad operand: RespErr", ops[i].name()), RESPERR_NDERR,
                      env.rn[r].last_atomic_err)
            if (dirty) expect_state(holder, k, ST_I);
            check_line(k, n + 5);
            k++;
            n++;
          end
    check_one_error();

    // A home read error on either or both beats: nothing is applied, the response carries
    // DERR (NDERR for AtomicStore), and only snooped bytes go back to memory
    foreach (ops[i])
      foreach (beats[b])
        for (int holder_kind = 0; holder_kind < 3; holder_kind++) begin
          int r = n % NUM_RN;
          int holder = (n + 9) % NUM_RN;
          int offset = (n % 2 ? 48 : 0) & ~((1 << sizes[i]) - 1);
          // Alone, beside a partial dirty holder, and with a bad operand as well
          if (holder_kind == 1) make_holder(holder, holder, k, ST_UDP);
          if (holder_kind == 2) env.rn[r].operand_err_beats = 2'b01;
          env.rn[r].operand_err_code = RESPERR_NDERR;
          arm_read_error(k, beats[b]);
          atomic_random(r, ops[i], k, sizes[i], offset, n % NUM_CLASS, n % NUM_PART);
          wait_idle();
          `TB_CHECK($sformatf("%s after a home read error: RespErr", ops[i].name()),
                    atomic_store(ops[i]) ? RESPERR_NDERR : RESPERR_DERR, env.rn[r].last_atomic_err)
          check_one_error();
          check_line(k, n + 5);
          k++;
          n++;
        end

    // A memory write that returns an error: an AtomicStore gets Comp with NDERR, and the CompData
    // of the others has gone already, so the error is only logged
    foreach (ops[i]) begin
      int r = n % NUM_RN;
      make_holder((n + 9) % NUM_RN, (n + 9) % NUM_RN, k, ST_UD);
      arm_write_error(k);
      atomic_random(r, ops[i], k, sizes[i], 0, n % NUM_CLASS, n % NUM_PART);
      wait_idle();
      `TB_CHECK($sformatf("%s with a failing memory write: RespErr", ops[i].name()),
                atomic_store(ops[i]) ? RESPERR_NDERR : RESPERR_OK, env.rn[r].last_atomic_err)
      `TB_CHECK("memory write errors left armed", 0, write_errors_armed())
      check_one_error();
      check_line(k, n + 5);
      k++;
      n++;
    end

    // A snoop answer with an error on a dirty line, a partial line or a clean one: the line is
    // bad without a home read, nothing is applied or written, and the dirty data is lost
    foreach (ops[i])
      foreach (snooped[h]) begin
        int r = n % NUM_RN;
        int holder = (n + 9) % NUM_RN;
        int reads;
        make_holder(holder, holder, k, snooped[h]);
        reads = mem_reads_of(k_line(k));
        env.rn[holder].snoop_err_beats[k_line(k)] = h == 1 ? 2'b10 : 2'b01;
        atomic_random(r, ops[i], k, sizes[i], 8 & ~((1 << sizes[i]) - 1), n % NUM_CLASS, n % NUM_PART);
        wait_idle();
        `TB_CHECK($sformatf("%s after a snoop error: RespErr", ops[i].name()),
                  atomic_store(ops[i]) ? RESPERR_NDERR : RESPERR_DERR, env.rn[r].last_atomic_err)
        `TB_CHECK($sformatf("%s after a snoop error: home reads", ops[i].name()), reads, mem_reads_of(k_line(k)))
        expect_state(holder, k, ST_I);
        check_one_error();
        check_line(k, n + 5);
        k++;
        n++;
      end
  endtask

  // ------------------------------------------------------------------
  // An atomic to a line whose back-invalidation is in flight. Lines base + j * SF_SETS fill one
  // filter set and line 0, held by requester 0 alone, is the victim of the next miss. Requester
  // 0 holds its answer back, and the atomic is sent while the slot waits for it, so its lookup
  // parks on the slot and replays after the victim's data is in memory.

  // The holder has the back-invalidation snoop and holds its answer back
  task wait_binv_snoop(line_t victim, int holder, longint snoops_before, string what);
    longint start = tb_ctx::cycle;
    while (!env.sb.binv_snoops.exists(victim) || env.sb.binv_snoops[victim] == snoops_before ||
           env.rn[holder].held.size() == 0) begin
      @(negedge vif.clk);
      if (tb_ctx::cycle - start > 5000) tb_ctx::fail({what, ": the victim was never back-invalidated"});
    end
  endtask

  task t_atomic_binv_in_flight();
    req_op_e ops[4] = '{REQ_ATOMIC_LOAD_ADD, REQ_ATOMIC_STORE_EOR, REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE};
    int sizes[4] = '{3, 2, 1, 4};
    longint unsigned base = 65000;
    atomics_on();
    mem_latency(20, 60);
    foreach (ops[i])
      for (int dirty = 0; dirty < 2; dirty++) begin
        line_t victim = k_line(base);
        int r = 8 + 2 * i + dirty;
        longint snoops_before;
        string victim_kind = dirty ? "dirty" : "clean";
        string what = $sformatf("%s during the back-invalidation of a %s victim", ops[i].name(), victim_kind);
        if (i % 2) what = {what, ", SnoopMe"};
        fill_set(base, 0, 0);
        if (dirty) begin
          env.rn[0].cmd_simple(tb_rn::CMD_STORE, base);
          wait_idle();
        end
        snoops_before = env.sb.binv_snoops.exists(victim) ? env.sb.binv_snoops[victim] : 0;
        env.rn[0].snp_resp_delay = 200;
        env.rn[20].cmd_req(REQ_READ_SHARED, base + SF_WAYS * SF_SETS);
        wait_binv_snoop(victim, 0, snoops_before, what);
        env.rn[r].snoop_me_next = i % 2;
        atomic_random(r, ops[i], base, sizes[i], 16 & ~((1 << sizes[i]) - 1), i % NUM_CLASS, i % NUM_PART);
        while (env.rn[r].ot.size() == 0) @(negedge vif.clk);
        `TB_ASSERT({what, ": the atomic was sent before the victim's holder answered"}, env.rn[0].held.size() != 0)
        wait_idle();
        env.rn[0].snp_resp_delay = 0;
        `TB_CHECK({what, ": one back-invalidation snoop"}, snoops_before + 1, env.sb.binv_snoops[victim])
        `TB_CHECK({what, ": RespErr"}, RESPERR_OK, env.rn[r].last_atomic_err)
        expect_state(0, base, ST_I);
        expect_state(r, base, ST_I);
        empty_set(base, SF_WAYS + 1);
        check_line(base, 3);
        base++;
      end
  endtask

  // ------------------------------------------------------------------
  // An atomic waits in the hazard chain behind a DCT read whose forwarder answers late, while a
  // miss in the set evicts the line. The back-invalidation waits for the head, the atomic's
  // lookup for the slot, and the atomic then misses and reads memory.

  task t_atomic_binv_chained();
    int delays[6] = '{0, 20, 120, 250, 300, 330};
    req_op_e ops[3] = '{REQ_ATOMIC_LOAD_SMAX, REQ_ATOMIC_COMPARE, REQ_ATOMIC_STORE_ADD};
    int sizes[3] = '{2, 3, 3};
    longint unsigned base = 66000;
    int hits = 0;
    atomics_on();
    mem_latency(20, 60);
    env.mesh.fwd_resp_delay = 300;
    foreach (delays[i]) begin
      line_t victim = k_line(base);
      longint snoops_before;
      bit raced = 0;
      int op = i % 3;
      fill_set(base, 0, 0);
      if (i % 2) begin
        env.rn[0].cmd_simple(tb_rn::CMD_STORE, base);
        wait_idle();
      end
      snoops_before = env.sb.binv_snoops.exists(victim) ? env.sb.binv_snoops[victim] : 0;
      env.rn[1].cmd_req(REQ_READ_ONCE, base);
      env.rn[2].cmd_simple(tb_rn::CMD_DELAY, base, '1, 4);
      atomic_random(2, ops[op], base, sizes[op], 8 & ~((1 << sizes[op]) - 1), i % NUM_CLASS, i % NUM_PART);
      env.rn[20].cmd_simple(tb_rn::CMD_DELAY, base, '1, 8 + delays[i]);
      env.rn[20].cmd_req(REQ_READ_SHARED, base + SF_WAYS * SF_SETS);
      cycles(2);
      while (!env.idle() || cm_quiet() != 0) begin
        @(negedge vif.clk);
        if (env.rn[2].busy.exists(victim) && env.sb.binv_snoops.exists(victim) && env.sb.binv_snoops[victim] > snoops_before)
          raced = 1;
        if (tb_ctx::cycle - env.last_progress > 5000) tb_ctx::fail("atomic_binv_chained: no progress");
      end
      wait_idle();
      $display("atomic_binv_chained: %s, miss %0d cycles after the head: the back-invalidation %s", ops[op].name(),
               delays[i], raced ? "ran while the atomic waited" : "ran after the atomic completed");
      if (raced) hits++;
      expect_state(0, base, ST_I);
      expect_state(2, base, ST_I);
      `TB_CHECK($sformatf("atomic_binv_chained run %0d: RespErr", i), RESPERR_OK, env.rn[2].last_atomic_err)
      empty_set(base, SF_WAYS + 1);
      check_line(base, 5);
      base++;
    end
    env.mesh.fwd_resp_delay = 0;
    $display("atomic_binv_chained: the back-invalidation ran while the atomic waited in %0d of %0d runs", hits,
             $size(delays));
    `TB_ASSERT("a back-invalidation of the line ran while an atomic waited in its chain", hits > 0)
  endtask

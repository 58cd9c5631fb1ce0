// Top-level tests, selected with +test=<name>
class tb_tests;
  virtual tb_if vif;
  tb_env env;

  function new(virtual tb_if vif, tb_env env);
    this.vif = vif;
    this.env = env;
  endfunction

  // Bookkeeping for errors we provoke on purpose
  int unsigned expected_err_status = 0;
  longint expected_retry_overflows = 0;

  // ------------------------------------------------------------------
  // Helpers

  task cycles(int n);
    repeat (n) @(negedge vif.clk);
  endtask

  task apb_access(logic write, logic [APB_ADDR_W-1:0] addr, logic [31:0] wdata,
                  output logic [31:0] rdata, output logic slverr);
    apb_op_t op;
    apb_res_t res;
    op.write = write;
    op.addr = addr;
    op.wdata = wdata;
    env.apb_ops.push_back(op);
    while (env.apb_results.size() == 0) @(negedge vif.clk);
    res = env.apb_results.pop_front();
    rdata = res.rdata;
    slverr = res.slverr;

    // The retry checker bounds the class pick by the class registers and the minimum quotas
    if (write && !slverr && addr == REG_CLASS_WEIGHT)
      tb_retry_check::class_regs_written(int'(wdata), tb_retry_check::class_age_limit);
    if (write && !slverr && addr == REG_CLASS_AGE_LIMIT)
      tb_retry_check::class_regs_written(tb_retry_check::class_weight, int'(wdata));
    if (write && !slverr && int'(addr - REG_QUOTA_MIN) < 4 * NUM_PART)
      tb_retry_check::quota_min[(addr - REG_QUOTA_MIN) / 4] = int'(wdata[6:0]);
  endtask

  task apb_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data, bit refused = 0);
    logic [31:0] rdata;
    logic slverr;
    apb_access(1'b1, addr, data, rdata, slverr);
    `TB_CHECK($sformatf("APB write 0x%03h PSLVERR", addr), refused, slverr)
  endtask

  task apb_read(logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
    logic slverr;
    apb_access(1'b0, addr, '0, data, slverr);
    `TB_CHECK($sformatf("APB read 0x%03h PSLVERR", addr), 0, slverr)
  endtask

  // Wait until the models are idle and the home owes nothing more. The home can still start
  // work that no model sees, for example a back-invalidation that waited for the last head of
  // its line snoops a few cycles after that head's CompAck, so the quiet state must last
  // IDLE_SETTLE cycles.
  localparam int IDLE_SETTLE = 64;

  task wait_idle(longint limit = 400000);
    longint start = tb_ctx::cycle;
    longint quiet_since = -1;
    longint settled_since = -1;
    while (1) begin
      if (env.idle() && cm_quiet() == 0) begin
        if (settled_since < 0) settled_since = tb_ctx::cycle;
        else if (tb_ctx::cycle - settled_since >= IDLE_SETTLE) break;
      end else begin
        settled_since = -1;
      end
      @(negedge vif.clk);

      // Models idle while the reference model still waits: nothing more will come
      if (!env.idle()) quiet_since = -1;
      else if (quiet_since < 0) quiet_since = tb_ctx::cycle;
      else if (tb_ctx::cycle - quiet_since > env.watchdog_cycles) tb_ctx::model(cm_quiet());
      if (tb_ctx::cycle - start > limit) begin
        if (!env.idle())
          tb_ctx::fail($sformatf("time-out: traffic did not drain within %0d cycles, %0d requests outstanding",
                                 limit, env.outstanding()));
        tb_ctx::model(cm_quiet());
      end
    end
    tb_ctx::model(cm_quiet());
    tb_ctx::model(cm_checkpoint());
    vif.sf_check_req++;
    while (vif.sf_check_done != vif.sf_check_req) @(negedge vif.clk);
  endtask

  function void expect_state(int r, longint unsigned k, int st);
    `TB_CHECK($sformatf("requester %0d state of line %0d (%s expected)", r, k, state_name(st)), st,
              env.rn[r].state(k_line(k)))
  endfunction

  // Memory model settings for whichever build runs
  function void mem_latency(int read_min, int read_max, int write_min = 20, int write_max = 60);
    env.sub.read_lat_min = read_min;
    env.sub.read_lat_max = read_max;
    env.sub.write_lat_min = write_min;
    env.sub.write_lat_max = write_max;
    env.axi.read_lat_min = read_min;
    env.axi.read_lat_max = read_max;
    env.axi.write_lat_min = write_min;
    env.axi.write_lat_max = write_max;
  endfunction

  // Measurements run with every AXI ready high
  function void mem_measure(real bw_cap, int latency);
    mem_latency(latency, latency);
    env.sub.bw_cap = bw_cap;
    env.axi.bw_cap = bw_cap;
    env.axi.stall_percent = 0;
  endfunction

  function void arm_read_error(longint unsigned k, logic [1:0] beats);
    if (env.axi_build) env.axi.read_err_beats[k_line(k)] = beats;
    else env.sub.read_err_beats[k_line(k)] = beats;
  endfunction

  function void arm_write_error(longint unsigned k);
    if (env.axi_build) env.axi.fail_write_response(k_line(k));
    else env.sub.fail_write_comp(k_line(k));
  endfunction

  function int write_errors_armed();
    return env.axi_build ? env.axi.write_err_lines.size() : env.sub.write_err_lines.size();
  endfunction

  function void disarm_write_errors();
    env.axi.write_err_lines.delete();
    env.sub.write_err_lines.delete();
  endfunction

  // Hold back memory write data: TXDAT credits in MESH, WREADY in AXI
  function void hold_write_data(bit hold);
    if (env.axi_build) env.axi.hold_w = hold;
    else env.mesh.withhold[CH_DAT] = hold;
  endfunction

  // Reset the whole system; optionally start an APB read so its setup phase is cycle 0. With
  // at_once set, i_rst_n falls at this negedge rather than the next one.
  task system_reset(int hold, bit apb_first = 0, bit at_once = 0);
    if (!at_once) @(negedge vif.clk);
    vif.rst_n = 1'b0;
    cycles(hold);
    vif.rst_n = 1'b1;
    if (apb_first) begin
      apb_op_t op;
      op.write = 1'b0;
      op.addr = REG_QUOTA_MAX;
      op.wdata = '0;
      repeat (RESET_LATENCY - 1) @(negedge vif.clk);
      env.apb_ops.push_back(op);
      env.apb_start_in_reset = 1;
      @(negedge vif.clk);
      env.apb_start_in_reset = 0;
    end
    cm_log_clear();
    expected_err_status = 0;
  endtask

  // Credit timing after reset, counted from cycle 0
  task wait_filter_init(bit check_first_request);
    longint start = tb_ctx::cycle;
    longint cycle0;
    while (env.mesh.first_rx_credit[0] < 0) begin
      @(negedge vif.clk);
      if (tb_ctx::cycle - start > 5000) tb_ctx::fail("RXREQ returned no credit within 5000 cycles of reset");
    end
    cycle0 = env.reset_release - 1;
    `TB_ASSERT($sformatf("first RXREQ credit in cycle %0d, after the 2048-cycle filter initialization and no later than 2064",
               env.mesh.first_rx_credit[0] - cycle0),
               env.mesh.first_rx_credit[0] - cycle0 >= SF_INIT_CYCLES &&
               env.mesh.first_rx_credit[0] - cycle0 <= 2064)
    `TB_ASSERT($sformatf("first RXRSP credit in cycle %0d, no later than 3",
               env.mesh.first_rx_credit[1] - cycle0),
               env.mesh.first_rx_credit[1] >= 0 && env.mesh.first_rx_credit[1] - cycle0 <= 3)
    `TB_ASSERT($sformatf("first RXDAT credit in cycle %0d, no later than 3",
               env.mesh.first_rx_credit[2] - cycle0),
               env.mesh.first_rx_credit[2] >= 0 && env.mesh.first_rx_credit[2] - cycle0 <= 3)
    cycles(2);
    if (check_first_request)
      `TB_CHECK("first request sent in the cycle of the first RXREQ credit", env.mesh.first_rx_credit[0],
                env.first_rxreq_valid)
  endtask

  // Error status and interrupt match the errors this test provoked. The model leaves a log
  // field at -1 where the specification does not say what it records.
  task check_errors();
    logic [31:0] status, info;
    int code, unit, src, txn, overflow;
    longint addr;
    apb_read(REG_ERR_STATUS, status);
    `TB_CHECK("ERR_STATUS holds exactly the provoked error codes", expected_err_status, status)
    `TB_CHECK("o_irq follows enabled error status", (expected_err_status & 32'hfffe) != 0, vif.irq)
    apb_read(REG_ERR_LOG_INFO, info);
    if (cm_log_view(code, unit, src, addr, txn, overflow)) begin
      logic [31:0] lo, hi, ltxn;
      apb_read(REG_ERR_LOG_ADDR_LO, lo);
      apb_read(REG_ERR_LOG_ADDR_HI, hi);
      apb_read(REG_ERR_LOG_TXN, ltxn);
      `TB_CHECK("ERR_LOG_INFO VALID", 1, info[31])
      `TB_CHECK("ERR_LOG_INFO CODE", code, info[3:0])
      if (unit >= 0) `TB_CHECK("ERR_LOG_INFO UNIT", unit, info[6:4])
      if (src >= 0) `TB_CHECK("ERR_LOG_INFO SRC_ID", src, info[15:8])
      if (overflow >= 0) `TB_CHECK("ERR_LOG_INFO OVERFLOW", overflow, info[30])
      `TB_CHECK("ERR_LOG_ADDR", addr, {hi[19:0], lo})
      if (txn >= 0) `TB_CHECK("ERR_LOG_TXN", txn, ltxn[11:0])
    end else begin
      `TB_CHECK("ERR_LOG_INFO VALID with no error provoked", 0, info[31])
    end
  endtask

  task clear_errors();
    apb_write(REG_ERR_CLEAR, 32'h8000_fffe);
    cm_log_clear();
    expected_err_status = 0;
    cycles(2);
    `TB_CHECK("o_irq low after ERR_CLEAR", 0, vif.irq)
  endtask

  // Checks that a run can be listed for as a known failure. A miss is held back until the
  // closing checks have run, so that everything else in the run is still checked, and then it
  // is printed with its tag and fails the run.
  string known_misses[$];

  function void check_known(string tag, string what, bit met);
    if (met) tb_ctx::checks++;
    else known_misses.push_back($sformatf("KNOWN-ISSUE %s: %s", tag, what));
  endfunction

  task finish_test();
    wait_idle();
    check_errors();
    tb_retry_check::report();
    check_known("class-bound", tb_retry_check::cross_miss(), tb_retry_check::cross_late == 0);
    `TB_CHECK("retries beyond the retry queue depth", expected_retry_overflows, cm_retry_overflows())

    // Held misses
    foreach (known_misses[i]) $display("%s", known_misses[i]);
    $display("%s: %0d passed, %0d failed", tb_ctx::test, tb_ctx::checks + cm_checks(), known_misses.size());
    if (known_misses.size() != 0) tb_ctx::fail("held checks missed, see the KNOWN-ISSUE lines above");
    $finish;
  endtask

  // Traffic presets
  function void traffic_random(int pool_size, longint budget, int class_mask = 4'b1111,
                               int part_hi = 15);
    for (int r = 0; r < NUM_RN; r++) begin
      tb_traffic t = env.rn[r].tr;
      t.enable = 1;
      t.fresh = 0;
      t.pool_base = 1 << 16;
      t.pool_size = pool_size;
      t.pool_stride = 1;
      t.budget = budget;
      t.max_out = 4;
      t.class_mask = class_mask;
      t.part_lo = 0;
      t.part_hi = part_hi;
    end
  endfunction

  function void traffic_reads_fresh(int max_out, int class_mask, int part_lo, int part_hi);
    for (int r = 0; r < NUM_RN; r++) begin
      tb_traffic t = env.rn[r].tr;
      t.enable = 1;
      t.fresh = 1;
      t.budget = -1;
      t.max_out = max_out;
      t.max_per_class = RETRY_DEPTH;
      t.class_mask = class_mask;
      t.part_lo = part_lo;
      t.part_hi = part_hi;
      t.small_read_percent = 0;
      t.w_read_no_snp = 1;
      t.w_read_once = 1;
      t.w_read_clean = 1;
      t.w_read_not_shared_dirty = 1;
      t.w_read_shared = 4;
      t.w_read_unique = 2;
    end
  endfunction

  function longint total_done();
    longint n = 0;
    for (int r = 0; r < NUM_RN; r++) n += env.rn[r].reads_done;
    return n;
  endfunction

  // Holder setup for a line: one requester ends in the given state
  task make_holder(int r, int helper, longint unsigned k, int st);
    case (st)
      ST_UC: env.rn[r].cmd_req(REQ_READ_SHARED, k);
      ST_UD: begin
        env.rn[r].cmd_req(REQ_READ_UNIQUE, k);
        env.rn[r].cmd_simple(tb_rn::CMD_STORE, k);
      end
      ST_SD: begin
        env.rn[r].cmd_req(REQ_READ_UNIQUE, k);
        env.rn[r].cmd_simple(tb_rn::CMD_STORE, k);
        wait_idle();
        env.rn[helper].cmd_req(REQ_READ_SHARED, k);
      end
      ST_UCE: begin
        env.rn[r].cmd_req(REQ_READ_SHARED, k);
        env.rn[r].cmd_simple(tb_rn::CMD_TO_UCE, k);
      end
      ST_UDP: begin
        env.rn[r].cmd_req(REQ_READ_SHARED, k);
        env.rn[r].cmd_simple(tb_rn::CMD_TO_UCE, k);
        env.rn[r].cmd_simple(tb_rn::CMD_STORE, k, 64'h0000_ff00_00ff_0f0f);
      end
      ST_I: begin
        env.rn[r].cmd_req(REQ_READ_SHARED, k);
        env.rn[r].cmd_simple(tb_rn::CMD_DROP, k);
      end
      default: ;
    endcase
    wait_idle();
    expect_state(r, k, st);
  endtask

  // ------------------------------------------------------------------
  // Directed tests

  task t_read_miss();
    longint unsigned k = 100;
    int r = 0;
    foreach (READ_OP[i])
      for (int c = 0; c < NUM_CLASS; c++) begin
        env.rn[r].cmd_req(READ_OP[i], k++, c, (r * 5) % NUM_PART);
        r = (r + 1) % NUM_RN;
      end
    wait_idle();

    for (int size = 0; size <= 6; size++) begin
      int offset = size == 6 ? 0 : (37 & ~((1 << size) - 1)) % 64;
      env.rn[r].cmd_req(REQ_READ_NO_SNP, k++, 0, 0, size, offset);
      r = (r + 1) % NUM_RN;
      env.rn[r].cmd_req(REQ_READ_ONCE, k++, 1, 1, size, offset);
      r = (r + 1) % NUM_RN;
    end
    wait_idle();

    for (int i = 0; i < NUM_RN; i++) env.rn[i].cmd_req(READ_OP[i % READ_OPS], k + i, i % NUM_CLASS, i % NUM_PART);
    k += NUM_RN;
    wait_idle();

    // Owner, then a sharer by DCT, then a read served from memory with the line shared
    env.rn[0].cmd_req(REQ_READ_SHARED, k);
    wait_idle();
    expect_state(0, k, ST_UC);
    env.rn[1].cmd_req(REQ_READ_SHARED, k);
    wait_idle();
    env.rn[2].cmd_req(REQ_READ_CLEAN, k);
    env.rn[3].cmd_req(REQ_READ_NO_SNP, k);
    wait_idle();
    expect_state(2, k, ST_SC);
    env.rn[4].cmd_req(REQ_READ_UNIQUE, k);
    wait_idle();
    expect_state(4, k, ST_UC);
    for (int i = 0; i < 4; i++) expect_state(i, k, ST_I);
  endtask

  task t_writeback();
    longint unsigned k = 1000;

    // WriteBackFull from UD, read back from memory
    make_holder(0, 0, k, ST_UD);
    env.rn[0].cmd_req(REQ_WRITE_BACK_FULL, k);
    wait_idle();
    expect_state(0, k, ST_I);
    env.rn[1].cmd_req(REQ_READ_NO_SNP, k);
    env.rn[2].cmd_req(REQ_READ_SHARED, k);
    wait_idle();

    // WriteBackFull from SD
    k++;
    make_holder(3, 4, k, ST_SD);
    env.rn[3].cmd_req(REQ_WRITE_BACK_FULL, k);
    wait_idle();
    env.rn[5].cmd_req(REQ_READ_NO_SNP, k);
    env.rn[6].cmd_req(REQ_READ_UNIQUE, k);
    wait_idle();

    // WriteCleanFull from UD and from SD, the writer keeping a clean copy
    k++;
    make_holder(7, 7, k, ST_UD);
    env.rn[7].cmd_req(REQ_WRITE_CLEAN_FULL, k);
    wait_idle();
    expect_state(7, k, ST_UC);
    env.rn[8].cmd_req(REQ_READ_NO_SNP, k);
    wait_idle();
    env.rn[7].cmd_simple(tb_rn::CMD_STORE, k);
    env.rn[7].cmd_req(REQ_WRITE_BACK_FULL, k);
    wait_idle();
    k++;
    make_holder(9, 10, k, ST_SD);
    env.rn[9].cmd_req(REQ_WRITE_CLEAN_FULL, k);
    wait_idle();
    expect_state(9, k, ST_SC);
    env.rn[11].cmd_req(REQ_READ_NO_SNP, k);
    env.rn[12].cmd_req(REQ_READ_UNIQUE, k);
    wait_idle();

    // WriteBackPtl from UDP, merged with memory by the subordinate
    k++;
    make_holder(13, 13, k, ST_UDP);
    env.rn[13].cmd_req(REQ_WRITE_BACK_PTL, k);
    wait_idle();
    env.rn[14].cmd_req(REQ_READ_SHARED, k);
    wait_idle();

    // WriteBackFull of a clean line is dropped
    k++;
    make_holder(15, 15, k, ST_UC);
    env.rn[15].cmd_req(REQ_WRITE_BACK_FULL, k);
    wait_idle();
    env.rn[16].cmd_req(REQ_READ_SHARED, k);
    wait_idle();

    // Every requester at once on its own line
    k = 2000;
    for (int r = 0; r < NUM_RN; r++) begin
      env.rn[r].cmd_req(REQ_READ_UNIQUE, k + r, r % NUM_CLASS, r % NUM_PART);
      env.rn[r].cmd_simple(tb_rn::CMD_STORE, k + r);
      env.rn[r].cmd_req(r % 2 ? REQ_WRITE_CLEAN_FULL : REQ_WRITE_BACK_FULL, k + r, r % NUM_CLASS, r % NUM_PART);
    end
    wait_idle();
    for (int r = 0; r < NUM_RN; r++) env.rn[(r + 1) % NUM_RN].cmd_req(REQ_READ_NO_SNP, k + r);
    wait_idle();
  endtask

  task t_evict();
    longint unsigned k = 3000;

    // Evict of the only copy, then a miss that snoops nobody
    make_holder(0, 0, k, ST_UC);
    env.rn[0].cmd_req(REQ_EVICT, k);
    wait_idle();
    env.rn[1].cmd_req(REQ_READ_SHARED, k);
    wait_idle();
    expect_state(1, k, ST_UC);

    // Evict by one sharer, then ReadUnique snoops the other only
    k++;
    env.rn[0].cmd_req(REQ_READ_SHARED, k);
    wait_idle();
    env.rn[1].cmd_req(REQ_READ_SHARED, k);
    wait_idle();
    env.rn[0].cmd_req(REQ_EVICT, k);
    wait_idle();
    env.rn[2].cmd_req(REQ_READ_UNIQUE, k);
    wait_idle();

    // Silent drop leaves a stale presence bit, answered with SnpResp I
    k++;
    make_holder(3, 3, k, ST_I);
    env.rn[4].cmd_req(REQ_READ_SHARED, k);
    wait_idle();
    env.rn[5].cmd_req(REQ_READ_UNIQUE, k);
    wait_idle();

    // Evict from UCE and from SC by every sharer
    k++;
    make_holder(6, 6, k, ST_UCE);
    env.rn[6].cmd_req(REQ_EVICT, k);
    wait_idle();
    k++;
    env.rn[7].cmd_req(REQ_READ_SHARED, k);
    wait_idle();
    for (int r = 8; r < 16; r++) begin
      env.rn[r].cmd_req(REQ_READ_SHARED, k);
      wait_idle();
    end
    for (int r = 7; r < 16; r++) env.rn[r].cmd_req(REQ_EVICT, k);
    wait_idle();
    env.rn[16].cmd_req(REQ_READ_UNIQUE, k);
    wait_idle();

    // Evict racing another requester's ReadUnique, both orders
    for (int order = 0; order < 2; order++) begin
      k++;
      make_holder(17, 17, k, ST_UC);
      if (order) env.rn[17].cmd_simple(tb_rn::CMD_DELAY, k, '1, 2);
      env.rn[17].cmd_req(REQ_EVICT, k);
      if (!order) env.rn[18].cmd_simple(tb_rn::CMD_DELAY, k, '1, 2);
      env.rn[18].cmd_req(REQ_READ_UNIQUE, k);
      wait_idle();
    end
  endtask

  task t_dct();
    int states[6] = '{ST_UC, ST_UD, ST_SD, ST_UCE, ST_UDP, ST_I};
    req_op_e reads[5] = '{REQ_READ_SHARED, REQ_READ_CLEAN, REQ_READ_NOT_SHARED_DIRTY, REQ_READ_ONCE, REQ_READ_UNIQUE};
    longint unsigned k = 4000;
    int n = 0;
    foreach (states[s])
      foreach (reads[q]) begin
        int holder = n % NUM_RN;
        int helper = (n + 11) % NUM_RN;
        int reader = (n + 21) % NUM_RN;
        make_holder(holder, helper, k, states[s]);
        env.rn[reader].cmd_req(reads[q], k, n % NUM_CLASS, n % NUM_PART);
        wait_idle();
        if (reads[q] == REQ_READ_UNIQUE) expect_state(holder, k, ST_I);
        env.rn[(n + 5) % NUM_RN].cmd_req(REQ_READ_NO_SNP, k);
        wait_idle();
        k++;
        n++;
      end
  endtask

  // A forwarding snoop or SnpUnique meets the owner's own copyback of the line
  task t_wb_snoop_cross();
    int states[3] = '{ST_UD, ST_SD, ST_UDP};
    req_op_e reads[5] = '{REQ_READ_SHARED, REQ_READ_CLEAN, REQ_READ_NOT_SHARED_DIRTY, REQ_READ_ONCE, REQ_READ_UNIQUE};
    longint unsigned k = 5000;
    int n = 0;
    foreach (states[s])
      foreach (reads[q])
        for (int delay = 0; delay < 4; delay++) begin
          int holder = n % NUM_RN;
          int reader = (n + 9) % NUM_RN;
          req_op_e wb = states[s] == ST_UDP ? REQ_WRITE_BACK_PTL : (delay == 3 ? REQ_WRITE_CLEAN_FULL : REQ_WRITE_BACK_FULL);
          make_holder(holder, (n + 17) % NUM_RN, k, states[s]);
          if (delay == 0) begin
            // copyback first
            env.rn[holder].cmd_req(wb, k);
            env.rn[reader].cmd_simple(tb_rn::CMD_DELAY, k, '1, 1);
            env.rn[reader].cmd_req(reads[q], k);
          end else begin
            env.rn[reader].cmd_req(reads[q], k);
            env.rn[holder].cmd_simple(tb_rn::CMD_DELAY, k, '1, delay);
            env.rn[holder].cmd_req(wb, k);
          end
          wait_idle();
          env.rn[(n + 3) % NUM_RN].cmd_req(REQ_READ_NO_SNP, k);
          wait_idle();
          k++;
          n++;
        end
  endtask

  task t_hazard_chain();
    mem_latency(10, 60);
    traffic_random(1, 14);
    for (int r = 0; r < NUM_RN; r++) begin
      env.rn[r].tr.max_out = 1;
      env.rn[r].tr.w_store = 6;
    end
    wait_idle();
    env.traffic(0);
    traffic_random(3, 10);
    wait_idle();
    env.traffic(0);
  endtask

  task t_retry_flood();
    logic [31:0] value;
    logic slverr;
    bit late;
    longint admissible = 0;
    apb_write(REG_QUOTA_MAX + 4 * 0, 8);
    apb_write(REG_QUOTA_MAX + 4 * 1, 12);
    apb_write(REG_QUOTA_MIN + 4 * 2, 6);
    tb_retry_check::capped[0] = 1;
    tb_retry_check::capped[1] = 1;

    // Refused writes leave the registers as they were
    apb_write(REG_QUOTA_MAX + 4 * 3, 0, 1);
    apb_write(REG_QUOTA_MAX + 4 * 2, 5, 1);
    apb_write(REG_QUOTA_MIN + 4 * 4, 79, 1);
    apb_write(REG_MEM_SLOTS, 0, 1);
    apb_read(REG_QUOTA_MAX + 4 * 3, value);
    `TB_CHECK("QUOTA_MAX(3) after a refused write", 84, value)
    apb_read(REG_QUOTA_MAX + 4 * 2, value);
    `TB_CHECK("QUOTA_MAX(2) after a refused write", 84, value)
    apb_read(REG_QUOTA_MIN + 4 * 4, value);
    `TB_CHECK("QUOTA_MIN(4) after a refused write", 0, value)
    apb_read(REG_MEM_SLOTS, value);
    `TB_CHECK("MEM_SLOTS after a refused write", 96, value)
    apb_access(1'b0, 12'hffc, '0, value, slverr);
    `TB_CHECK("PSLVERR on an unmapped offset", 1, slverr)
    apb_write(REG_CLASS_WEIGHT, 32'h4321);
    apb_write(REG_CLASS_AGE_LIMIT, 8);
    apb_write(REG_COUNT_CLEAR, 1);
    traffic_random(4096, 40, 4'b1111, 3);
    for (int r = 0; r < NUM_RN; r++) begin
      env.rn[r].tr.max_out = 8;
      env.rn[r].tr.pcrd_return_percent = 10;
    end
    wait_idle();
    env.traffic(0);
    `TB_ASSERT("retry flood produced retries", env.sb.retry_acks > 0)
    for (int c = 0; c < NUM_CLASS; c++) begin
      apb_read(REG_GRANT_COUNT + 4 * c, value);
      `TB_CHECK($sformatf("GRANT_COUNT(%0d) matches PCrdGrants seen on TXRSP", c), env.sb.grants[c], value)
      apb_read(REG_RETRY_COUNT + 4 * c, value);
      `TB_CHECK($sformatf("RETRY_COUNT(%0d) matches RetryAcks seen on TXRSP", c), env.sb.retries[c], value)
    end

    // Retries of partitions 0 and 1 also wait for their own partition at its maximum quota, so
    // their waits are printed apart. The target applies to the retries of partitions 2 and 3.
    late = 0;
    tb_retry_check::printed = 1;
    for (int c = 0; c < NUM_CLASS; c++) begin
      tb_retry_check::stats_t s = tb_retry_check::stats[c];
      `TB_CHECK($sformatf("class %0d worst wait for the charged grant agrees with the reference model", c),
                cm_starvation_worst(c), s.worst_charged)
      $display("FIGURE retry_flood %s class %0d: %0d retries, %0d grants, starvation wait %0d grants at worst over %0d retries of partitions 2 and 3 (target 64), %0d over %0d retries of capped partitions 0 and 1, wait for the charged grant %0d at worst (no target)",
               tb_ctx::variant, c, env.sb.retries[c], env.sb.grants[c], s.worst, s.count, s.worst_held,
               s.count_held, s.worst_charged);
      if (s.worst > 64) late = 1;
      admissible += s.count;
    end
    `TB_ASSERT("retries of uncapped partitions were measured", admissible > 0)
    begin
      longint returned = 0;
      for (int r = 0; r < NUM_RN; r++) returned += env.rn[r].grants_returned;
      $display("retry_flood: %0d credits handed back with PCrdReturn", returned);
      `TB_ASSERT("retry flood handed credits back", returned > 0)
    end
    if (late) tb_ctx::fail("starvation: a retry of an uncapped partition waited more than 64 grants of its class");
    tb_ctx::checks++;
  endtask

  // A requester breaks the retry rule: its ninth retry of one class is logged and never
  // credited, while the other requesters of that class and partition are served as usual
  task t_retry_rule_breach();
    logic [31:0] value;
    longint start;
    int breaker = 5;
    int others[3] = '{6, 7, 20};
    pa_t ninth_addr;
    int ninth_txn;
    int latency_min = env.sub.read_lat_min;
    int latency_max = env.sub.read_lat_max;
    env.sub.read_lat_min = 600;
    env.sub.read_lat_max = 600;
    apb_write(REG_QUOTA_MAX + 4 * 9, 2);
    apb_write(REG_COUNT_CLEAR, 1);
    tb_retry_check::rule_breaker = breaker;
    tb_retry_check::capped[9] = 1;

    // Two long reads fill partition 9, then nine retries from the breaker and two from another
    env.rn[others[0]].cmd_req(REQ_READ_SHARED, 21000, 0, 9);
    env.rn[others[1]].cmd_req(REQ_READ_SHARED, 21001, 0, 9);
    cycles(40);
    env.rn[breaker].break_retry_rule = 1;
    env.rn[breaker].tr.max_per_class = 16;
    for (int i = 0; i < RETRY_DEPTH + 1; i++) env.rn[breaker].cmd_req(REQ_READ_SHARED, 21100 + i, 0, 9);
    start = tb_ctx::cycle;
    while (env.rn[breaker].retry_queue.size() < RETRY_DEPTH + 1) begin
      @(negedge vif.clk);
      if (tb_ctx::cycle - start > 2000) tb_ctx::fail("the breaker's nine requests were not all retried");
    end
    ninth_txn = env.rn[breaker].retry_queue[RETRY_DEPTH];
    ninth_addr = env.rn[breaker].ot[ninth_txn].req.addr;
    env.rn[others[2]].cmd_req(REQ_READ_SHARED, 21200, 0, 9);
    env.rn[others[2]].cmd_req(REQ_READ_SHARED, 21201, 0, 9);
    `TB_CHECK("requester breaches seen by the retry checker", 1, tb_retry_check::breaches[breaker])
    `TB_CHECK("TxnID of the retry beyond the queue depth", ninth_txn, tb_retry_check::breach_txn)
    `TB_CHECK("retries the home queued for the breaker", RETRY_DEPTH,
              tb_retry_check::waiting_count(breaker, 0))

    // Every queued retry is credited; one of the breaker's retries stays without a credit
    start = tb_ctx::cycle;
    while (env.rn[breaker].ot.size() != 1 || !env.rn[others[2]].idle() || !env.rn[others[0]].idle() ||
           !env.rn[others[1]].idle()) begin
      @(negedge vif.clk);
      if (tb_ctx::cycle - start > 20000) tb_ctx::fail("credits for the queued retries did not arrive");
    end
    cycles(1000);
    `TB_CHECK("breaker requests left without a credit", 1, env.rn[breaker].retry_queue.size())
    `TB_CHECK("retries the home still holds for the breaker", 0, tb_retry_check::waiting_count(breaker, 0))
    for (int i = 0; i < 3; i++)
      `TB_CHECK($sformatf("requester %0d had no retry breach", others[i]), 0, tb_retry_check::breaches[others[i]])

    // The error path: status, interrupt and log name the breaker's ninth request
    expected_err_status = 1 << ERR_RETRY_OVERFLOW;
    expected_retry_overflows = 1;
    check_errors();
    apb_read(REG_ERR_LOG_INFO, value);
    `TB_CHECK("ERR_LOG_INFO CODE", ERR_RETRY_OVERFLOW, value[3:0])
    `TB_CHECK("ERR_LOG_INFO UNIT", ERR_SRC_INGRESS, value[6:4])
    `TB_CHECK("ERR_LOG_INFO SRC_ID", RN_BASE + breaker, value[15:8])
    `TB_CHECK("ERR_LOG_INFO OVERFLOW", 0, value[30])
    apb_read(REG_ERR_LOG_ADDR_LO, value);
    `TB_CHECK("ERR_LOG_ADDR_LO", ninth_addr[31:0], value)
    apb_read(REG_ERR_LOG_TXN, value);
    `TB_CHECK("ERR_LOG_TXN", ninth_txn, value[11:0])
    apb_read(REG_RETRY_COUNT, value);
    `TB_CHECK("RETRY_COUNT(0) counts the RetryAck of the ninth retry", env.sb.retries[0], value)

    // The breaker recovers its request with a fresh attempt, and partition 9 serves a flood again
    env.sub.read_lat_min = latency_min;
    env.sub.read_lat_max = latency_max;
    apb_write(REG_QUOTA_MAX + 4 * 9, 84);
    env.rn[breaker].break_retry_rule = 0;
    env.rn[breaker].resend_uncredited();
    traffic_reads_fresh(8, 4'b0001, 9, 9);
    for (int r = 0; r < NUM_RN; r++) env.rn[r].tr.budget = 6;
    wait_idle();
    env.traffic(0);
    `TB_CHECK("retry overflows counted by the reference model", 1, cm_retry_overflows())
  endtask

  // Malformed request shapes, each answered with its error response
  function req_flit_t raw_req(req_op_e op, int size, pa_t addr, bit allow_retry = 1);
    req_flit_t f = '0;
    f.qos = 4'h0;
    f.tgt_id = HOME_NID;
    f.opcode = op;
    f.size = size_t'(size);
    f.addr = addr;
    f.allow_retry = allow_retry;
    return f;
  endfunction

  task t_malformed_requests();
    req_flit_t f;
    pa_t base = line_pa(6000);
    pa_t other_slice = base ^ (pa_t'(1) << SLICE_LSB);
    int bad_ops[10] = '{7'h07, 7'h0e, 7'h0f, 7'h10, 7'h1b, 7'h1f, 7'h32, 7'h40, 7'h55, 7'h7f};
    int unbuilt[16] = '{7'h08, 7'h09, 7'h0a, 7'h0b, 7'h0c, 7'h12, 7'h13, 7'h16, 7'h17, 7'h18, 7'h19, 7'h1a,
                        7'h20, 7'h28, 7'h30, 7'h31};
    req_flit_t shapes[$];

    foreach (bad_ops[i]) shapes.push_back(raw_req(req_op_e'(bad_ops[i]), 6, base));
    foreach (unbuilt[i]) begin
      int size = unbuilt[i] >= 7'h20 ? (unbuilt[i] == 7'h31 ? 3 : 2) : 6;
      // A class built in this release is legal, so its raw request would run its flow
      if (req_supported(req_op_e'(unbuilt[i]))) continue;
      shapes.push_back(raw_req(req_op_e'(unbuilt[i]), size, base));
    end
    shapes.push_back(raw_req(REQ_READ_SHARED, 5, base));
    shapes.push_back(raw_req(REQ_READ_SHARED, 7, base));
    shapes.push_back(raw_req(REQ_READ_UNIQUE, 0, base));
    shapes.push_back(raw_req(REQ_READ_ONCE, 3, base | 4));
    shapes.push_back(raw_req(REQ_READ_NO_SNP, 7, base));
    shapes.push_back(raw_req(REQ_WRITE_BACK_FULL, 5, base));
    shapes.push_back(raw_req(REQ_WRITE_CLEAN_FULL, 6, base | 32));
    shapes.push_back(raw_req(REQ_EVICT, 6, base | 8));
    shapes.push_back(raw_req(REQ_READ_SHARED, 6, other_slice));
    shapes.push_back(raw_req(REQ_WRITE_BACK_FULL, 6, other_slice));
    shapes.push_back(raw_req(REQ_EVICT, 6, other_slice));
    shapes.push_back(raw_req(REQ_READ_NO_SNP, 6, other_slice));
    shapes.push_back(raw_req(REQ_READ_SHARED, 6, base, 0));
    shapes.push_back(raw_req(REQ_WRITE_BACK_FULL, 6, base, 0));
    shapes.push_back(raw_req(REQ_EVICT, 6, base, 0));

    // Back to back from one requester, then spread over all of them
    foreach (shapes[i]) env.rn[3].cmd_raw(shapes[i]);
    wait_idle();
    foreach (shapes[i]) env.rn[i % NUM_RN].cmd_raw(shapes[i]);
    wait_idle();

    // Credit returns that hold no credit are dropped
    f = raw_req(REQ_PCRD_RETURN, 0, '0, 0);
    f.src_id = RN_BASE + 4;
    f.txn_id = 12'h100;
    env.mesh.send_req(f);

    // A source outside the requester range
    foreach (shapes[i])
      if (i % 3 == 0) begin
        f = shapes[i];
        f.src_id = STRAY_NID;
        f.txn_id = txn_t'(i);
        env.mesh.send_req(f);
      end
    cycles(200);
    wait_idle();
    check_log_counts();
    check_errors();
    clear_errors();

    // Malformed requests that carry a credit, spent while the home is flooded
    for (int r = 0; r < 8; r++)
      for (int i = 0; i < 3; i++) env.rn[r].hijack.push_back(shapes[(r * 3 + i) % (shapes.size() - 3)]);
    traffic_reads_fresh(8, 4'b0001, 0, 0);
    for (int r = 0; r < NUM_RN; r++) env.rn[r].tr.budget = 24;
    wait_idle();
    env.traffic(0);
    for (int r = 0; r < 8; r++)
      `TB_CHECK($sformatf("requester %0d spent every credit on a malformed request", r), 0,
                env.rn[r].hijack.size())

    // The released IDs serve a full flood again
    traffic_reads_fresh(8, 4'b1111, 0, 15);
    for (int r = 0; r < NUM_RN; r++) env.rn[r].tr.budget = 16;
    wait_idle();
    env.traffic(0);
    check_log_counts();
  endtask

  task check_log_counts();
    expected_err_status = cm_log_status();
  endtask

  // Traffic with credits withheld on every TX channel in turn, then on all at random
  task t_backpressure();
    for (int c = 0; c < 4; c++) env.mesh.tx_pool_size[c] = (c == CH_DAT) ? 2 : 1;
    system_reset(8);
    wait_filter_init(0);
    env.mesh.rx_stall_percent = 20;
    traffic_random(256, -1);
    for (int c = 0; c < 4; c++) begin
      cycles(500);
      env.mesh.withhold[c] = 1;
      cycles(1500);
      env.mesh.withhold[c] = 0;
    end
    for (int c = 0; c < 4; c++) env.mesh.withhold_percent[c] = 70;
    cycles(4000);
    env.mesh.withhold = '{1, 1, 1, 1};
    cycles(800);
    env.mesh.withhold = '{0, 0, 0, 0};
    env.traffic(0);
    wait_idle();
    for (int c = 0; c < 4; c++) env.mesh.withhold_percent[c] = 0;
    env.mesh.rx_stall_percent = 0;
    `TB_ASSERT("backpressure run completed requests", total_done() > 500)
  endtask

  // Flits on the sink DBID, due at once, so RXRSP and RXDAT carry one at their first credit.
  // The home drops them without a log entry and returns their credits.
  task reset_sink_flits(output longint rsp_sent, output longint dat_sent);
    tb_mesh::rsp_ev_t r;
    tb_mesh::dat_ev_t d;
    longint start;
    r.t = 0;
    r.f = '0;
    r.f.tgt_id = HOME_NID;
    r.f.src_id = RN_BASE + 9;
    r.f.txn_id = SINK_DBID;
    r.f.opcode = RSP_COMP_ACK;
    env.mesh.to_home_rsp.push_front(r);
    d.t = 0;
    d.f = '0;
    d.f.tgt_id = HOME_NID;
    d.f.src_id = RN_BASE + 10;
    d.f.txn_id = SINK_DBID;
    d.f.opcode = DAT_NON_COPY_BACK_WR_DATA;
    env.mesh.to_home_dat.push_front(d);
    rsp_sent = -1;
    dat_sent = -1;
    start = tb_ctx::cycle;
    while (rsp_sent < 0 || dat_sent < 0) begin
      @(negedge vif.clk);
      if (rsp_sent < 0 && env.mesh.to_home_rsp.size() == 0) rsp_sent = tb_ctx::cycle;
      if (dat_sent < 0 && env.mesh.to_home_dat.size() == 0) dat_sent = tb_ctx::cycle;
      if (tb_ctx::cycle - start > 20) tb_ctx::fail("sink flits not sent within 20 cycles of reset");
    end
  endtask

  task check_first_apb();
    while (env.apb_results.size() == 0) @(negedge vif.clk);
    begin
      apb_res_t res = env.apb_results.pop_front();
      `TB_CHECK("APB access in cycle 0 answered without wait states", 0, res.wait_cycles)
      `TB_CHECK("APB QUOTA_MAX(0) reset value", 84, res.rdata)
      `TB_CHECK("APB PSLVERR of the first access", 0, res.slverr)
    end
  endtask

  // Resets under traffic, one of them during the filter initialization of the one before. After
  // each, APB is read in cycle 0, RXRSP and RXDAT carry a flit at their first credit, and RXREQ
  // carries a request at its first credit.
  task t_reset_mid_traffic();
    for (int iter = 0; iter < 4; iter++) begin
      logic [31:0] value;
      longint rsp_sent, dat_sent;
      traffic_random(256, -1);
      cycles(1500 + tb_rng::below(1500));
      if (iter == 2) begin
        system_reset(4 + tb_rng::below(16), 1);
        check_first_apb();
        cycles(200 + tb_rng::below(1600));
        `TB_CHECK("RXREQ credit withheld during the filter initialization", -1, env.mesh.first_rx_credit[0])
      end
      system_reset(4 + tb_rng::below(16), 1);
      fork
        check_first_apb();
        reset_sink_flits(rsp_sent, dat_sent);
      join
      `TB_CHECK("RXRSP flit sent in the cycle of the first RXRSP credit", env.mesh.first_rx_credit[1], rsp_sent)
      `TB_CHECK("RXDAT flit sent in the cycle of the first RXDAT credit", env.mesh.first_rx_credit[2], dat_sent)
      wait_filter_init(1);
      `TB_CHECK("RXRSP credits back after the sink flit", RXRSP_CREDITS, env.mesh.rx_credits[1])
      `TB_CHECK("RXDAT credits back after the sink flit", RXDAT_CREDITS, env.mesh.rx_credits[2])
      apb_read(REG_SF_STATUS, value);
      `TB_CHECK("SF_STATUS INIT_DONE", 1, value[0])
      check_errors();
    end
    cycles(2000);
    env.traffic(0);
    wait_idle();
  endtask

  // The filter macros start from random contents; nothing may decode as a hit or an error
  task t_reset_random_ram();
    logic [31:0] value;
    traffic_random(512, 30);
    for (int iter = 0; iter < 2; iter++) begin
      wait_idle();
      env.traffic(0);
      apb_read(REG_SF_UNCORRECTABLE, value);
      `TB_CHECK("no uncorrectable filter errors from random initial RAM", 0, value)
      apb_read(REG_SF_STATUS, value);
      `TB_CHECK("SF_STATUS after random initial RAM", 1, value)
      check_errors();
      if (iter == 0) begin
        traffic_random(512, 30);
        system_reset(6, 1);
        while (env.apb_results.size() == 0) @(negedge vif.clk);
        void'(env.apb_results.pop_front());
        wait_filter_init(1);
      end
    end
  endtask

  task t_random();
    random_errors(1);
    mem_latency(20, 250, 5, 200);
    traffic_random(384, 60);
    mix_all_classes();
    mix_stash();
    for (int r = 0; r < NUM_RN; r++) env.rn[r].tr.pcrd_return_percent = 5;
    wait_idle();
    env.traffic(0);
    // Lines of one filter set, more than its ways
    traffic_random(48, 25);
    mix_all_classes();
    mix_stash();
    for (int r = 0; r < NUM_RN; r++) begin
      env.rn[r].tr.pool_base = 3 << 16;
      env.rn[r].tr.pool_stride = SF_SETS;
    end
    wait_idle();
    env.traffic(0);
    random_lost_reread_phase();
    print_mix();
    print_stash();
    print_random_errors();
    print_lost_rereads();
  endtask

  // A read must not overtake a writeback's memory write held back by TXDAT credits
  task t_wb_then_read_reorder();
    req_op_e wbs[3] = '{REQ_WRITE_BACK_FULL, REQ_WRITE_CLEAN_FULL, REQ_WRITE_BACK_PTL};
    longint unsigned k = 7000;
    mem_latency(10, 300, 5, 300);
    foreach (wbs[w]) begin
      for (int i = 0; i < 8; i++)
        make_holder(i, i, k + i, wbs[w] == REQ_WRITE_BACK_PTL ? ST_UDP : ST_UD);
      hold_write_data(1);
      for (int i = 0; i < 8; i++) begin
        env.rn[i].cmd_req(wbs[w], k + i);
        env.rn[8 + i].cmd_simple(tb_rn::CMD_DELAY, k + i, '1, 2);
        env.rn[8 + i].cmd_req(i % 2 ? REQ_READ_SHARED : REQ_READ_NO_SNP, k + i);
      end
      cycles(500);
      hold_write_data(0);
      wait_idle();
      k += 8;
    end
  endtask

  // A forwarder's response arrives long after the requester's CompAck
  task t_dct_late_fwd_resp();
    longint unsigned k = 8000;
    env.mesh.fwd_resp_delay = 400;
    for (int i = 0; i < 8; i++) make_holder(i, i, k + i, i % 2 ? ST_UD : ST_UC);
    for (int i = 0; i < 8; i++) begin
      env.rn[8 + i].cmd_req(i % 3 == 0 ? REQ_READ_ONCE : REQ_READ_SHARED, k + i);
      env.rn[16 + i].cmd_simple(tb_rn::CMD_DELAY, k + i, '1, 20);
      env.rn[16 + i].cmd_req(REQ_READ_UNIQUE, k + i);
    end
    for (int r = 24; r < NUM_RN; r++) begin
      tb_traffic t = env.rn[r].tr;
      t.enable = 1;
      t.fresh = 1;
      t.max_out = 8;
      t.budget = 40;
      t.class_mask = 4'b1111;
    end
    wait_idle();
    env.traffic(0);
    env.mesh.fwd_resp_delay = 0;
  endtask

  // IDs must not be reused while their memory write data waits for TXDAT credits
  task t_id_reuse_tx_backpressure();
    longint unsigned k = 9000;
    env.mesh.withhold_percent[CH_DAT] = 85;
    env.mesh.withhold_percent[CH_RSP] = 40;
    for (int round = 0; round < 3; round++) begin
      for (int r = 0; r < NUM_RN; r++) begin
        env.rn[r].cmd_req(REQ_READ_UNIQUE, k + r, r % NUM_CLASS, r % NUM_PART);
        env.rn[r].cmd_simple(tb_rn::CMD_STORE, k + r);
        env.rn[r].cmd_req(REQ_WRITE_BACK_FULL, k + r, r % NUM_CLASS, r % NUM_PART);
        env.rn[r].cmd_req(REQ_READ_SHARED, k + 100 + r, r % NUM_CLASS, r % NUM_PART);
        env.rn[r].cmd_req(REQ_READ_NO_SNP, k + r, r % NUM_CLASS, r % NUM_PART);
      end
      wait_idle();
      k += 200;
    end
    env.mesh.withhold_percent[CH_DAT] = 0;
    env.mesh.withhold_percent[CH_RSP] = 0;
  endtask

  // Reads against a holder of a partial dirty line
  task t_udp_snoop_merge();
    req_op_e reads[5] = '{REQ_READ_SHARED, REQ_READ_CLEAN, REQ_READ_NOT_SHARED_DIRTY, REQ_READ_ONCE, REQ_READ_UNIQUE};
    logic [63:0] masks[4] = '{64'h0000_0000_0000_00ff, 64'hffff_0000_0000_0000, 64'h8000_0001_0100_0080, 64'h7fff_ffff_ffff_fffe};
    longint unsigned k = 10000;
    int n = 0;
    foreach (masks[m])
      foreach (reads[q]) begin
        int holder = n % NUM_RN;
        int reader = (n + 13) % NUM_RN;
        env.rn[holder].cmd_req(REQ_READ_SHARED, k);
        env.rn[holder].cmd_simple(tb_rn::CMD_TO_UCE, k);
        env.rn[holder].cmd_simple(tb_rn::CMD_STORE, k, masks[m]);
        wait_idle();
        expect_state(holder, k, ST_UDP);
        env.rn[reader].cmd_req(reads[q], k);
        wait_idle();
        expect_state(holder, k, ST_I);
        env.rn[(n + 7) % NUM_RN].cmd_req(REQ_READ_NO_SNP, k);
        wait_idle();
        k++;
        n++;
      end
  endtask

  // Errors provoked so far match the log, which is then cleared
  task check_one_error();
    check_log_counts();
    check_errors();
    clear_errors();
  endtask

  task drop_copy(int r, longint unsigned k);
    if (env.rn[r].state(k_line(k)) inside {ST_UC, ST_SC, ST_UCE}) begin
      env.rn[r].cmd_simple(tb_rn::CMD_DROP, k);
      wait_idle();
    end
  endtask

  // Memory errors by beat: DMT reads, home reads merged with snooped data, and write Comps
  task t_mem_error_beat();
    logic [1:0] beats[3] = '{2'b01, 2'b10, 2'b11};
    req_op_e merge_reads[4] = '{REQ_READ_SHARED, REQ_READ_CLEAN, REQ_READ_NOT_SHARED_DIRTY, REQ_READ_ONCE};
    req_op_e copybacks[3] = '{REQ_WRITE_BACK_FULL, REQ_WRITE_BACK_PTL, REQ_WRITE_CLEAN_FULL};
    longint unsigned k = 11000;
    int n = 0;

    // DMT reads of lines no cache holds, the error goes to the requester only
    foreach (READ_OP[i])
      foreach (beats[b]) begin
        int r = n % NUM_RN;
        arm_read_error(k, beats[b]);
        env.rn[r].cmd_req(READ_OP[i], k, n % NUM_CLASS, n % NUM_PART);
        wait_idle();
        drop_copy(r, k);
        k++;
        n++;
      end
    check_one_error();

    // DMT read SC of a shared line, and the DMT fallback after a UCE owner's SnpResp. The
    // reader drops the line it was sent with DERR.
    foreach (beats[b]) begin
      int r = n % NUM_RN;
      env.rn[r].cmd_req(REQ_READ_SHARED, k);
      wait_idle();
      env.rn[(r + 1) % NUM_RN].cmd_req(REQ_READ_SHARED, k);
      wait_idle();
      arm_read_error(k, beats[b]);
      env.rn[(r + 2) % NUM_RN].cmd_req(REQ_READ_CLEAN, k);
      wait_idle();
      expect_state((r + 2) % NUM_RN, k, ST_I);
      k++;
      make_holder(r, r, k, ST_UCE);
      arm_read_error(k, beats[b]);
      env.rn[(r + 3) % NUM_RN].cmd_req(REQ_READ_SHARED, k);
      wait_idle();
      expect_state((r + 3) % NUM_RN, k, ST_I);
      k++;
      n += 4;
    end
    check_one_error();

    // Home reads merged with a UDP holder's bytes, every beat pattern
    foreach (merge_reads[q])
      foreach (beats[b]) begin
        int holder = n % NUM_RN;
        int reader = (n + 13) % NUM_RN;
        make_holder(holder, holder, k, ST_UDP);
        arm_read_error(k, beats[b]);
        env.rn[reader].cmd_req(merge_reads[q], k);
        wait_idle();
        expect_state(holder, k, ST_I);
        check_one_error();
        drop_copy(reader, k);
        env.rn[(n + 7) % NUM_RN].cmd_req(REQ_READ_NO_SNP, k);
        wait_idle();
        k++;
        n++;
      end

    // Copybacks whose memory write Comp carries an error
    foreach (copybacks[c]) begin
      int holder = n % NUM_RN;
      make_holder(holder, holder, k, copybacks[c] == REQ_WRITE_BACK_PTL ? ST_UDP : ST_UD);
      arm_write_error(k);
      env.rn[holder].cmd_req(copybacks[c], k);
      wait_idle();
      check_one_error();
      drop_copy(holder, k);
      env.rn[(n + 5) % NUM_RN].cmd_req(REQ_READ_NO_SNP, k);
      wait_idle();
      k++;
      n++;
    end

    // The merged line written back after a UDP snoop, with a failing Comp
    begin
      int holder = n % NUM_RN;
      int reader = (n + 13) % NUM_RN;
      make_holder(holder, holder, k, ST_UDP);
      arm_write_error(k);
      env.rn[reader].cmd_req(REQ_READ_SHARED, k);
      wait_idle();
      check_one_error();
      drop_copy(reader, k);
      k++;
      n++;
    end

    // A back-invalidation of a dirty victim, with a failing Comp. The victim is one of
    // sixteen dirty lines of one set, so every one of them is armed and the rest disarmed after.
    begin
      longint unsigned base = 12000;
      for (int j = 0; j < SF_WAYS; j++) begin
        env.rn[j].cmd_req(REQ_READ_UNIQUE, base + j * SF_SETS);
        env.rn[j].cmd_simple(tb_rn::CMD_STORE, base + j * SF_SETS);
      end
      wait_idle();
      for (int j = 0; j < SF_WAYS; j++) arm_write_error(base + j * SF_SETS);
      env.rn[SF_WAYS].cmd_req(REQ_READ_SHARED, base + SF_WAYS * SF_SETS);
      wait_idle();
      `TB_CHECK("back-invalidation wrote exactly one armed line", SF_WAYS - 1, write_errors_armed())
      disarm_write_errors();
      check_one_error();
    end
  endtask

  // Snoop answers that carry an error
  task t_snoop_error();
    logic [1:0] beats[2] = '{2'b01, 2'b10};
    int owners[2] = '{ST_UC, ST_UD};
    req_op_e merge_reads[4] = '{REQ_READ_SHARED, REQ_READ_CLEAN, REQ_READ_NOT_SHARED_DIRTY, REQ_READ_ONCE};
    longint unsigned k = 13000;
    int n = 0;

    // A UDP holder's partial data with a bad beat is never written, and R gets DERR
    foreach (merge_reads[q])
      foreach (beats[b]) begin
        int holder = n % NUM_RN;
        int reader = (n + 13) % NUM_RN;
        make_holder(holder, holder, k, ST_UDP);
        env.rn[holder].snoop_err_beats[k_line(k)] = beats[b];
        env.rn[reader].cmd_req(merge_reads[q], k);
        wait_idle();
        expect_state(holder, k, ST_I);
        check_one_error();
        drop_copy(reader, k);
        env.rn[(n + 7) % NUM_RN].cmd_req(REQ_READ_NO_SNP, k);
        wait_idle();
        k++;
        n++;
      end

    // A forwarder's SnpRespFwded with an error, after it has served R by DCT
    foreach (owners[o]) begin
      int holder = n % NUM_RN;
      int reader = (n + 13) % NUM_RN;
      make_holder(holder, holder, k, owners[o]);
      env.rn[holder].snoop_err_beats[k_line(k)] = 2'b01;
      env.rn[reader].cmd_req(REQ_READ_SHARED, k);
      wait_idle();
      check_one_error();
      env.rn[(n + 7) % NUM_RN].cmd_req(REQ_READ_UNIQUE, k);
      wait_idle();
      k++;
      n++;
    end

    // A back-invalidation answered with bad dirty data writes nothing. The victim is one of
    // sixteen dirty lines of one set, so every holder is armed and the rest disarmed after.
    begin
      longint unsigned base = 14000;
      int armed = 0;
      for (int j = 0; j < SF_WAYS; j++) begin
        env.rn[j].cmd_req(REQ_READ_UNIQUE, base + j * SF_SETS);
        env.rn[j].cmd_simple(tb_rn::CMD_STORE, base + j * SF_SETS);
      end
      wait_idle();
      for (int j = 0; j < SF_WAYS; j++) env.rn[j].snoop_err_beats[k_line(base + j * SF_SETS)] = 2'b10;
      env.rn[SF_WAYS].cmd_req(REQ_READ_SHARED, base + SF_WAYS * SF_SETS);
      wait_idle();
      for (int j = 0; j < SF_WAYS; j++) begin
        armed += env.rn[j].snoop_err_beats.size();
        env.rn[j].snoop_err_beats.delete();
      end
      `TB_CHECK("back-invalidation snooped exactly one armed holder", SF_WAYS - 1, armed)
      check_one_error();
      for (int j = 0; j <= SF_WAYS; j++) env.rn[(j + 20) % NUM_RN].cmd_req(REQ_READ_NO_SNP, base + j * SF_SETS);
      wait_idle();
    end
  endtask

  // ------------------------------------------------------------------
  // Measurements

  task measure_reads(int warmup, int window, output real rate, output longint done);
    longint start;
    cycles(warmup);
    start = total_done();
    cycles(window);
    done = total_done() - start;
    rate = real'(done) / real'(window);
  endtask

  task t_throughput(bit four_class);
    real rate;
    longint done;
    longint dmt_start, sum_start;
    mem_measure(0.0, 150);
    traffic_reads_fresh(4, four_class ? 4'b1111 : 4'b0001, 0, 15);
    dmt_start = env.sb.dmt_reads;
    sum_start = env.sb.dmt_latency_sum;
    measure_reads(3000, 20000, rate, done);
    env.traffic(0);
    wait_idle();
    if (env.axi_build) begin
      // The 0.45 target is the MESH build's; the AXI figure is printed beside it
      $display("FIGURE %s AXI: %0.3f lines/cycle (%0d reads in 20000 cycles, 32 requesters, 4 outstanding, AXI memory 150 cycles, mesh 4 cycles), no target (MESH target 0.45)",
               tb_ctx::test, rate, done);
      `TB_ASSERT("AXI throughput run completed reads", done > 0)
      return;
    end
    $display("FIGURE %s %s: %0.3f lines/cycle (%0d reads in 20000 cycles, 32 requesters, 4 outstanding, memory 150 cycles, mesh 4 cycles), target 0.45",
             tb_ctx::test, tb_ctx::variant, rate, done);
    $display("FIGURE %s %s: home latency RXREQ flit to TXREQ flit %0d cycles at best, %0.1f on average under load (budget 9 with no wait)",
             tb_ctx::test, tb_ctx::variant, env.sb.dmt_latency_min,
             real'(env.sb.dmt_latency_sum - sum_start) / real'(env.sb.dmt_reads - dmt_start));
    if (rate < 0.45)
      tb_ctx::fail($sformatf("throughput %0.3f lines/cycle is below the 0.45 target", rate));
    tb_ctx::checks++;
  endtask

  task t_fairness_saturate();
    longint hi, lo;
    real ratio;
    tb_retry_check::stats_t s;
    mem_measure(0.0, 150);
    traffic_reads_fresh(4, 4'b0001, 0, 0);
    cycles(3000);
    env.clear_stats();
    cm_starvation_clear();

    // Our checker sees TXRSP at the requesters, one mesh latency later than the model
    cycles(env.mesh.latency);
    tb_retry_check::clear_stats();
    cycles(100000);
    env.traffic(0);
    for (int r = 0; r < NUM_RN; r++) env.rn[r].count_enable = 0;
    hi = 0;
    lo = -1;
    for (int r = 0; r < NUM_RN; r++) begin
      if (env.rn[r].done_count > hi) hi = env.rn[r].done_count;
      if (lo < 0 || env.rn[r].done_count < lo) lo = env.rn[r].done_count;
    end
    wait_idle();
    s = tb_retry_check::stats[0];
    ratio = lo > 0 ? real'(hi) / real'(lo) : 1.0e9;
    for (int r = 0; r < NUM_RN; r++)
      $display("fairness_saturate: requester %0d completed %0d", r, env.rn[r].done_count);
    $display("FIGURE fairness_saturate %s: max/min per-requester completions %0d/%0d = %0.3f over 100000 cycles, target 1.15",
             tb_ctx::variant, hi, lo, ratio);
    $display("FIGURE fairness_saturate %s: starvation wait %0d class grants at worst over %0d wait segments, target 64",
             tb_ctx::variant, s.worst, s.count);
    $display("FIGURE fairness_saturate %s: wait for the charged grant %0d class grants at worst, no target",
             tb_ctx::variant, s.worst_charged);
    tb_retry_check::printed = 1;
    `TB_CHECK("worst wait for the charged grant agrees with the reference model", cm_starvation_worst(0),
              s.worst_charged)
    `TB_CHECK("retried requests measured by the reference model", cm_starvation_count(0), s.count_charged)
    `TB_ASSERT("retried requests were measured", s.count > 0)
    if (ratio > 1.15) tb_ctx::fail($sformatf("fairness ratio %0.3f is above the 1.15 target", ratio));
    if (s.worst > 64) tb_ctx::fail($sformatf("starvation wait of %0d grants is above the 64 target", s.worst));
    tb_ctx::checks += 2;
  endtask

  // Protected partition 0 with 16 reserved trackers against 15 flooding partitions
  task flood_phase(bit flood, int window, output real part_rate[NUM_PART], output real rn_rate[NUM_RN]);
    longint base_part[NUM_PART];
    longint base_rn[NUM_RN];
    for (int r = 0; r < NUM_RN; r++) begin
      tb_traffic t = env.rn[r].tr;
      t.enable = r < 2 || flood;
      t.fresh = 1;
      t.budget = -1;
      t.max_out = 8;
      t.class_mask = r < 2 ? 4'b0011 : 4'b0001;
      t.part_lo = r < 2 ? 0 : 1 + (r - 2) % 15;
      t.part_hi = t.part_lo;
      t.small_read_percent = 0;
    end
    cycles(3000);
    for (int p = 0; p < NUM_PART; p++) begin
      base_part[p] = 0;
      for (int r = 0; r < NUM_RN; r++) base_part[p] += env.rn[r].done_part[p];
    end
    for (int r = 0; r < NUM_RN; r++) base_rn[r] = env.rn[r].done_count;
    cycles(window);
    for (int p = 0; p < NUM_PART; p++) begin
      longint n = 0;
      for (int r = 0; r < NUM_RN; r++) n += env.rn[r].done_part[p];
      part_rate[p] = real'(n - base_part[p]) / real'(window);
    end
    for (int r = 0; r < NUM_RN; r++) rn_rate[r] = real'(env.rn[r].done_count - base_rn[r]) / real'(window);
    env.traffic(0);
    wait_idle();
  endtask

  // Maximum bucket of each flood partition in partition_flood_max_rate, 0.0061 lines per cycle,
  // 0.092 for the fifteen against the 0.3 that memory serves
  localparam int FLOOD_MAX_RATE = 400;
  localparam int FLOOD_MAX_DEPTH = 2;

  task t_partition_flood(bit max_rates = 0);
    real solo_part[NUM_PART], solo_rn[NUM_RN], flood_part[NUM_PART], flood_rn[NUM_RN];
    real kept;
    longint binv_before = 0;
    // The flood partitions share a pool that the test keeps full, so they are
    // admissible only now and then and are held back on purpose.
    for (int p = 1; p < NUM_PART; p++) tb_retry_check::pool_held[p] = 1;
    apb_write(REG_QUOTA_MIN + 4 * 0, 16);
    apb_write(REG_MEM_SLOTS, 45);
    apb_write(REG_BUCKET_MIN_RATE + 4 * 0, 5898);
    if (max_rates)
      for (int p = 1; p < NUM_PART; p++) begin
        apb_write(REG_BUCKET_MAX_RATE + 4 * p, FLOOD_MAX_RATE);
        apb_write(REG_BUCKET_DEPTH + 4 * p, FLOOD_MAX_DEPTH << 8);
      end
    mem_measure(0.3, 150);
    if (!max_rates) start_rate_watch();
    flood_phase(0, 20000, solo_part, solo_rn);
    if (max_rates) begin
      foreach (env.sb.binv_snoops[line]) binv_before += env.sb.binv_snoops[line];
      start_rate_watch();
    end
    flood_phase(1, 20000, flood_part, flood_rn);
    for (int p = 0; p < NUM_PART; p++)
      $display("FIGURE %s %s partition %0d: solo %0.4f, flood %0.4f lines/cycle", tb_ctx::test, tb_ctx::variant, p,
               solo_part[p], flood_part[p]);
    for (int r = 0; r < NUM_RN; r++)
      $display("%s: requester %0d solo %0.4f, flood %0.4f lines/cycle", tb_ctx::test, r, solo_rn[r], flood_rn[r]);
    kept = solo_part[0] > 0 ? flood_part[0] / solo_part[0] : 0.0;
    $display("FIGURE %s %s: protected partition keeps %0.1f%% of its solo throughput, target 90%%",
             tb_ctx::test, tb_ctx::variant, 100.0 * kept);
    if (max_rates) check_flood_max_rates(binv_before);
    else check_partition_flood_rates();
    check_flood_spread(flood_part);
    check_known("isolation", $sformatf("partition 0 keeps %0.1f%% of its solo throughput, below the 90%% target",
                                       100.0 * kept), kept >= 0.9);
  endtask

  // Partitions 1 to 15 are configured alike, so the flood must serve them alike
  task check_flood_spread(real flood_part[NUM_PART]);
    real hi = 0.0, lo = -1.0, ratio;
    int hi_part = 1, lo_part = 1;
    for (int p = 1; p < NUM_PART; p++) begin
      if (flood_part[p] > hi) begin
        hi = flood_part[p];
        hi_part = p;
      end
      if (lo < 0.0 || flood_part[p] < lo) begin
        lo = flood_part[p];
        lo_part = p;
      end
    end
    ratio = lo > 0.0 ? hi / lo : 1.0e9;
    $display("FIGURE %s %s: flood partitions max/min throughput %0.4f/%0.4f (partitions %0d and %0d) = %0.3f, target 1.15",
             tb_ctx::test, tb_ctx::variant, hi, lo, hi_part, lo_part, ratio);
    if (ratio > 1.15)
      tb_ctx::fail($sformatf("flood partitions: throughput ratio %0.3f between partitions %0d and %0d is above the 1.15 target",
                             ratio, hi_part, lo_part));
    tb_ctx::checks++;
  endtask

  `include "tb_tests_flows.svh"
  `include "tb_tests_mem.svh"
  `include "tb_tests_stash.svh"
  `include "tb_tests_atomic.svh"
  `include "tb_tests_retry.svh"
  `include "tb_tests_errors.svh"
  `include "tb_tests_lost.svh"
  `include "tb_tests_bcast.svh"
  `include "tb_tests_mem_beats.svh"
  `include "tb_tests_cover.svh"
  `include "tb_tests_smoke.svh"
  `include "tb_tests_model.svh"
  `include "tb_tests_snoop_stray.svh"
  `include "tb_tests_poison_random.svh"
  `include "tb_tests_dropped.svh"
  `include "tb_tests_class_aging.svh"
  `include "tb_tests_reset.svh"

  // ------------------------------------------------------------------
  // Dispatcher

  task run(string name);
    system_reset(8);
    wait_filter_init(0);

    case (name)
      "read_miss": t_read_miss();
      "writeback": t_writeback();
      "evict": t_evict();
      "dct": t_dct();
      "wb_snoop_cross": t_wb_snoop_cross();
      "hazard_chain": t_hazard_chain();
      "retry_flood": t_retry_flood();
      "retry_rule_breach": t_retry_rule_breach();
      "malformed_requests": t_malformed_requests();
      "backpressure": t_backpressure();
      "reset_mid_traffic": t_reset_mid_traffic();
      "reset_random_ram": t_reset_random_ram();
      "random": t_random();
      "wb_then_read_reorder": t_wb_then_read_reorder();
      "dct_late_fwd_resp": t_dct_late_fwd_resp();
      "id_reuse_tx_backpressure": t_id_reuse_tx_backpressure();
      "udp_snoop_merge": t_udp_snoop_merge();
      "mem_error_beat": t_mem_error_beat();
      "snoop_error": t_snoop_error();
      "throughput_four_class": t_throughput(1);
      "throughput_one_class": t_throughput(0);
      "fairness_saturate": t_fairness_saturate();
      "partition_flood": t_partition_flood();
      "partition_flood_max_rate": t_partition_flood(1);
      "lent_tokens": t_lent_tokens();
      "clean_unique_fields": t_opcode_fields(REQ_CLEAN_UNIQUE);
      "make_unique_fields": t_opcode_fields(REQ_MAKE_UNIQUE);
      "clean_shared_fields": t_opcode_fields(REQ_CLEAN_SHARED);
      "clean_invalid_fields": t_opcode_fields(REQ_CLEAN_INVALID);
      "make_invalid_fields": t_opcode_fields(REQ_MAKE_INVALID);
      "write_no_snp_full_fields": t_opcode_fields(REQ_WRITE_NO_SNP_FULL);
      "write_no_snp_ptl_fields": t_opcode_fields(REQ_WRITE_NO_SNP_PTL);
      "write_unique_full_fields": t_opcode_fields(REQ_WRITE_UNIQUE_FULL);
      "write_unique_ptl_fields": t_opcode_fields(REQ_WRITE_UNIQUE_PTL);
      "excl_livelock": t_excl_livelock();
      "wu_ptl_merge": t_wu_ptl_merge();
      "clean_unique_after_back_invalidation": t_clean_unique_after_back_invalidation();
      "binv_race_chained_read": t_binv_race_chained_read();
      "writeback_crossing_forwarding_snoop": t_writeback_crossing_forwarding_snoop();
      "snoop_cross_clean_invalid": t_snoop_cross(0);
      "snoop_cross_make_invalid": t_snoop_cross(1);
      "snoop_cross_unique": t_snoop_cross(2);
      "snoop_cross_clean_shared": t_snoop_cross(3);
      "binv_throttle": t_binv_throttle();
      "mem_error_resp": t_mem_error_resp();
      "monitors": t_monitors();
      "stash_decline_all_classes_retrying": t_stash_decline_all_classes_retrying();
      "stash_pull_filter_miss": t_stash_pull_filter_miss();
      "stash_to_holder": t_stash_to_holder();
      "stash_race_target_request": t_stash_race_target_request();
      "stash_fields": t_stash_fields();
      "atomic_operand": t_atomic_operand();
      "atomic_counter": t_atomic_counter();
      "atomic_vs_owner_same_cycle": t_atomic_vs_owner_same_cycle();
      "atomic_fields": t_atomic_fields();
      "atomic_errors": t_atomic_errors();
      "retry_rr_eight_vs_one": t_retry_rr_eight_vs_one();
      "retry_class_regs_mid_flood": t_retry_class_regs_mid_flood();
      "debt_hold_same_line": t_debt_hold_same_line();
      "atomic_operand_beat_checks": t_atomic_operand_beat_checks();
      "mem_data_wrong_source": t_mem_data_wrong_source();
      "mem_data_bogus_beat": t_mem_data_bogus_beat();
      "broadcast_atomic_stash": t_broadcast_atomic_stash();
      "stash_wufs_holder_snoop_error": t_stash_wufs_holder_snoop_error();
      "lost_dirty_line": t_lost_dirty_line();
      "broadcast_read_dataless": t_broadcast_read_dataless();
      "broadcast_snoop_error": t_broadcast_snoop_error();
      "lost_dirty_stash": t_lost_dirty_stash();
      "lost_dirty_copyback_cross": t_lost_dirty_copyback_cross();
      "lost_dirty_write_error": t_lost_dirty_write_error();
      "atomic_binv_in_flight": t_atomic_binv_in_flight();
      "atomic_binv_chained": t_atomic_binv_chained();
      "retry_held_two_classes": t_retry_held_two_classes();
      "retry_rare_partition_older": t_retry_rare_partition_older();
      "ingress_error_log": t_ingress_error_log();
      "pcrd_return_top_class": t_pcrd_return_top_class();
      "unexpected_response": t_unexpected_response();
      "quota_write_mid_flood": t_quota_write_mid_flood();
      "poison_clear_mid_read": t_poison_clear_mid_read();
      "poison_clear_read_copy": t_poison_clear_read_copy();
      "followup_later_request": t_followup_later_request();
      "poison_table_overflow": t_poison_table_overflow();
      "smoke": t_smoke();
      "broadcast_overflow_hit": t_broadcast_overflow_hit();
      "broadcast_write_unique": t_broadcast_write_unique();
      "broadcast_write_behind_retry": t_broadcast_write_behind_retry();
      "lost_dirty_partial_followup": t_lost_dirty_partial_followup();
      "snoop_stray_beat": t_snoop_stray_beat();
      "poison_clear_random": t_poison_clear_random();
      "compack_retire": t_compack_retire();
      "read_miss_back_to_back": t_read_miss_back_to_back();
      "unexpected_rsp_opcode": t_unexpected_rsp_opcode();
      "write_data_cancel": t_write_data_cancel();
      "atomic_clear_be_operand": t_atomic_clear_be_operand();
      "evict_o_owner": t_evict_o_owner();
      "class_age_limit_1": t_class_age_limit(1);
      "class_age_limit_2": t_class_age_limit(2);
      "other_side_reset": t_other_side_reset();
      default: tb_ctx::fail($sformatf("unknown test %s", name));
    endcase
    finish_test();
  endtask
endclass

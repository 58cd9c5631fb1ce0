// Memory-side tests: regulator, monitors and memory errors, on both builds

  localparam logic [APB_ADDR_W-1:0] REG_BUCKET_MAX_RATE = 12'h140;
  localparam logic [APB_ADDR_W-1:0] REG_BUCKET_DEPTH = 12'h180;

  // Thirty percent of the 0.3 lines per cycle that the memory models serve
  localparam int MIN_RATE_30_PERCENT = 5898;

  function longint unsigned mem_writes();
    return env.axi_build ? env.axi.writes : env.sub.writes;
  endfunction

  // ------------------------------------------------------------------
  // Memory rate of each partition, counted at the memory model

  localparam int RESET_MAX_RATE = 16'hffff;
  localparam int RESET_MAX_DEPTH = 255;

  int rate_line_part[line_t];
  bit rate_line_shared[line_t];
  int rate_reads_start[line_t];
  int rate_owed[NUM_PART];
  longint rate_start_cycle;
  bit rate_watch_on;

  // Partition of every line that a requester has a request outstanding on. A
  // request that reads memory lives at least the memory latency, so sampling
  // every four cycles sees each one. We also keep the most requests that the
  // enabled requesters may hold in each partition.
  task sample_line_parts();
    while (rate_watch_on) begin
      int allowed[NUM_PART];
      foreach (allowed[p]) allowed[p] = 0;
      for (int r = 0; r < NUM_RN; r++) begin
        tb_traffic t = env.rn[r].tr;
        if (t.enable)
          for (int p = t.part_lo; p <= t.part_hi; p++) allowed[p] += t.max_out;
      end
      foreach (allowed[p]) if (allowed[p] > rate_owed[p]) rate_owed[p] = allowed[p];
      for (int r = 0; r < NUM_RN; r++)
        foreach (env.rn[r].ot[t]) begin
          line_t line = pa_line(env.rn[r].ot[t].req.addr);
          int part = int'(env.rn[r].ot[t].req.part_id);
          if (rate_line_part.exists(line) && rate_line_part[line] != part) rate_line_shared[line] = 1;
          rate_line_part[line] = part;
        end
      cycles(4);
    end
  endtask

  task start_rate_watch();
    rate_line_part.delete();
    rate_line_shared.delete();
    foreach (rate_owed[p]) rate_owed[p] = 0;
    if (env.axi_build) rate_reads_start = env.axi.reads_of;
    else rate_reads_start = env.sub.reads_of;
    rate_start_cycle = tb_ctx::cycle;
    rate_watch_on = 1;
    fork
      sample_line_parts();
    join_none
  endtask

  // Memory reads since start_rate_watch, by partition. A test that calls this
  // must have no partition write back, so that every memory write is a
  // back-invalidation write, which is charged to no partition.
  task stop_rate_watch(output longint lines[NUM_PART], output longint watched);
    int reads_now[line_t];
    int unknown = 0;
    int shared = 0;
    watched = tb_ctx::cycle - rate_start_cycle;
    rate_watch_on = 0;
    if (env.axi_build) reads_now = env.axi.reads_of;
    else reads_now = env.sub.reads_of;
    foreach (lines[p]) lines[p] = 0;
    foreach (reads_now[line]) begin
      int count = reads_now[line] - (rate_reads_start.exists(line) ? rate_reads_start[line] : 0);
      if (count == 0) continue;
      if (!rate_line_part.exists(line)) unknown += count;
      else if (rate_line_shared.exists(line)) shared += count;
      else lines[rate_line_part[line]] += count;
    end
    for (int r = 0; r < NUM_RN; r++) begin
      tb_traffic t = env.rn[r].tr;
      `TB_ASSERT($sformatf("requester %0d writes nothing back, so its partition is charged no memory write", r),
                 t.fresh || (t.w_write_back == 0 && t.w_write_clean == 0 && t.w_write_unique == 0 &&
                             t.w_no_snp_pool == 0))
    end
    `TB_CHECK("memory reads of lines no requester had a request on", 0, unknown)
    `TB_CHECK("memory reads of lines that requests of two partitions shared", 0, shared)
  endtask

  // Every send is charged to a partition with a whole token of the bucket of
  // its level, except the requests of heads that a back-invalidation slot
  // waits on, which go as debt (see Bandwidth regulation in the Interface
  // chapter). With a minimum rate and depth no higher than the maximum ones,
  // the maximum bucket therefore never drops below zero but by that debt. Over
  // W cycles a partition is charged at most rate x W / 65536 lines of refill,
  // plus the depth it may hold at the start, plus the debt it may owe at the
  // end. Once its maximum bucket is below zero the partition is in debt, so
  // admission takes no new request of it above its minimum quota, and the
  // debt is at most the requests it already had, which the requesters'
  // max_out bounds. The throttled tenant has no minimum quota, and for the
  // partitions with one the bound leaves ample room. With no lines shared
  // between partitions no send is lent, so each line is charged to the
  // partition whose requests touched it.
  task check_rates(string name, longint lines[NUM_PART], longint watched, int max_rate[NUM_PART],
                   int max_depth[NUM_PART]);
    for (int p = 0; p < NUM_PART; p++) begin
      int outstanding = rate_owed[p];
      real tokens = real'(max_rate[p]) * real'(watched) / 65536.0 + real'(max_depth[p]);
      if (lines[p] == 0) continue;
      $display("%s %s: partition %0d read %0d lines in %0d cycles (%0.5f lines/cycle), %0.1f tokens, %0d requests it may owe",
               name, tb_ctx::variant, p, lines[p], watched, real'(lines[p]) / real'(watched), tokens, outstanding);
      if (real'(lines[p]) > tokens + real'(outstanding))
        tb_ctx::fail($sformatf("partition %0d read %0d memory lines in %0d cycles, above its maximum of %0.1f tokens plus %0d owed",
                               p, lines[p], watched, tokens, outstanding));
      tb_ctx::checks++;
    end
  endtask

  // Lines k = base + j * SF_SETS all fall in the filter set of base
  function void pool_in_set(tb_traffic t, longint unsigned base, int lines);
    t.fresh = 0;
    t.pool_base = base;
    t.pool_stride = SF_SETS;
    t.pool_size = lines;
  endfunction

  // Protected partition 0 reads new lines of one filter set. With the tenant on, partition 1
  // fills the same set with dirty lines by ReadUnique under a tiny maximum rate, so the
  // back-invalidation slots wait on its heads.
  task throttle_phase(bit tenant, longint unsigned set_base, int window, output real protected_rate,
                      output real tenant_rate, output longint binv_writes, output longint lines[NUM_PART],
                      output longint watched);
    longint base_rn[NUM_RN];
    longint writes_start;
    for (int r = 0; r < NUM_RN; r++) begin
      tb_traffic t = env.rn[r].tr;
      t.enable = r < 2 || (tenant && r < 10);
      t.budget = -1;
      t.max_out = r < 2 ? 8 : 4;
      t.class_mask = r < 2 ? 4'b0011 : 4'b0001;
      t.part_lo = r < 2 ? 0 : 1;
      t.part_hi = t.part_lo;
      t.small_read_percent = 0;
      t.w_read_no_snp = 0;
      t.w_read_once = 0;
      t.w_upgrade = 0;
      t.w_write_back = 0;
      t.w_write_clean = 0;
      t.w_to_uce = 0;
      if (r < 2) begin
        pool_in_set(t, set_base + SF_SETS * (1024 + (r + 2 * tenant) * 16384), 16384);
        t.w_read_clean = 1;
        t.w_read_not_shared_dirty = 1;
        t.w_read_shared = 4;
        t.w_read_unique = 2;
        t.w_store = 0;
        t.w_evict = 1;
        t.w_drop = 1;
      end else begin
        pool_in_set(t, set_base + (r - 2) * 8 * SF_SETS, 8);
        t.w_read_clean = 0;
        t.w_read_not_shared_dirty = 0;
        t.w_read_shared = 0;
        t.w_read_unique = 1;
        t.w_store = 4;
        t.w_evict = 0;
        t.w_drop = 0;
      end
    end
    start_rate_watch();
    cycles(3000);
    for (int r = 0; r < NUM_RN; r++) base_rn[r] = env.rn[r].reads_done;
    writes_start = mem_writes();
    cycles(window);
    protected_rate = 0.0;
    tenant_rate = 0.0;
    for (int r = 0; r < 10; r++) begin
      real rate = real'(env.rn[r].reads_done - base_rn[r]) / real'(window);
      if (r < 2) protected_rate += rate;
      else tenant_rate += rate;
    end
    binv_writes = mem_writes() - writes_start;
    env.traffic(0);

    // The tenant's debt would keep its last retries waiting for a long time at its own rate, so
    // the rate count stops before it is raised.
    stop_rate_watch(lines, watched);
    if (tenant) apb_write(REG_BUCKET_MAX_RATE + 4 * 1, 16'hffff);
    wait_idle();
  endtask

  task t_binv_throttle();
    longint unsigned set_base = 12'h2c7;
    real solo, solo_tenant, flood, flood_tenant, kept;
    longint solo_writes, flood_writes;
    longint solo_lines[NUM_PART], flood_lines[NUM_PART];
    longint solo_watched, flood_watched;
    int max_rate[NUM_PART], max_depth[NUM_PART];
    apb_write(REG_QUOTA_MIN + 4 * 0, 16);
    apb_write(REG_MEM_SLOTS, 45);
    apb_write(REG_BUCKET_MIN_RATE + 4 * 0, MIN_RATE_30_PERCENT);
    apb_write(REG_BUCKET_MIN_RATE + 4 * 1, 0);
    apb_write(REG_BUCKET_MAX_RATE + 4 * 1, 64);
    apb_write(REG_BUCKET_DEPTH + 4 * 1, 32'h0100);
    apb_write(REG_BUCKET_MAX_RATE + 4 * 1, 0, 1);
    apb_write(REG_BUCKET_DEPTH + 4 * 1, 32'h00ff, 1);
    mem_measure(0.3, 150);

    // The tenant's retries can wait out its debt, so their waits are printed apart
    tb_retry_check::capped[1] = 1;
    throttle_phase(0, set_base, 20000, solo, solo_tenant, solo_writes, solo_lines, solo_watched);
    throttle_phase(1, set_base, 20000, flood, flood_tenant, flood_writes, flood_lines, flood_watched);
    kept = solo > 0.0 ? flood / solo : 0.0;
    $display("FIGURE binv_throttle %s: protected partition %0.4f lines/cycle alone, %0.4f beside the throttled tenant (%0.1f%%, target 90%%)",
             tb_ctx::variant, solo, flood, 100.0 * kept);
    $display("binv_throttle %s: tenant %0.4f lines/cycle at a maximum rate of 1/1024, %0d back-invalidation writes in the window",
             tb_ctx::variant, flood_tenant, flood_writes);
    `TB_ASSERT("the tenant's dirty lines were back-invalidated to memory", flood_writes > 0)

    // The tenant may read its tokens (rate times window, plus a depth of one) and,
    // beyond them, only requests admitted before it fell into debt, because its new
    // requests are retried and its credits withheld while it is in debt. That is at most
    // its 32 outstanding requests in each of two debt periods that meet the window.
    `TB_ASSERT($sformatf("tenant at %0.4f lines/cycle is held to its rate and debt", flood_tenant),
               flood_tenant <= (20000.0 / 1024.0 + 1.0 + 2.0 * 32.0) / 20000.0)
    if (kept < 0.9)
      tb_ctx::fail($sformatf("protected partition keeps %0.1f%% of its throughput beside a throttled tenant, below the 90%% target",
                             100.0 * kept));
    tb_ctx::checks++;

    // Rates as written above, the tenant at 64 (1/1024 line per cycle) and a depth of one line
    foreach (max_rate[p]) begin
      max_rate[p] = RESET_MAX_RATE;
      max_depth[p] = RESET_MAX_DEPTH;
    end
    max_rate[1] = 64;
    max_depth[1] = 1;
    check_rates("binv_throttle solo", solo_lines, solo_watched, max_rate, max_depth);
    check_rates("binv_throttle flood", flood_lines, flood_watched, max_rate, max_depth);
    $display("FIGURE binv_throttle %s: tenant read %0d memory lines in %0d cycles (%0.5f lines/cycle), %0.1f tokens at its maximum",
             tb_ctx::variant, flood_lines[1], flood_watched, real'(flood_lines[1]) / real'(flood_watched),
             64.0 * real'(flood_watched) / 65536.0 + 1.0);
    `TB_ASSERT("the tenant's memory reads were counted", flood_lines[1] > 0)
  endtask

  // ------------------------------------------------------------------
  // Memory errors: every beat pattern and both AXI codes, one logged error at a time

  task mem_error_cases(logic [1:0] code, ref longint unsigned k, ref int n);
    logic [1:0] beats[3] = '{2'b01, 2'b10, 2'b11};
    env.axi.err_code = code;

    // A miss is a home read in AXI and a DMT read in MESH, where only the requester sees the error
    foreach (beats[b]) begin
      int r = n % NUM_RN;
      arm_read_error(k, beats[b]);
      env.rn[r].cmd_req(REQ_READ_SHARED, k, n % NUM_CLASS, n % NUM_PART);
      wait_idle();
      check_one_error();
      drop_copy(r, k);
      k++;
      n++;
    end

    // A home read merged with a UDP holder's bytes
    foreach (beats[b]) begin
      int holder = n % NUM_RN;
      int reader = (n + 11) % NUM_RN;
      make_holder(holder, holder, k, ST_UDP);
      arm_read_error(k, beats[b]);
      env.rn[reader].cmd_req(REQ_READ_SHARED, k, n % NUM_CLASS, n % NUM_PART);
      wait_idle();
      check_one_error();
      drop_copy(reader, k);
      k++;
      n++;
    end

    // A failing write response on a copyback, then the line read back
    begin
      int holder = n % NUM_RN;
      make_holder(holder, holder, k, ST_UD);
      arm_write_error(k);
      env.rn[holder].cmd_req(REQ_WRITE_BACK_FULL, k);
      wait_idle();
      `TB_CHECK("armed write error was used", 0, write_errors_armed())
      check_one_error();
      env.rn[(n + 3) % NUM_RN].cmd_req(REQ_READ_NO_SNP, k);
      wait_idle();
      k++;
      n++;
    end
  endtask

  task t_mem_error_resp();
    longint unsigned k = 15000;
    int n = 0;
    if (env.axi_build) begin
      mem_error_cases(2'b10, k, n);
      mem_error_cases(2'b11, k, n);
    end else begin
      mem_error_cases(2'b00, k, n);
    end

    // Random errors under traffic: the status bits must match, the log must hold one of them
    env.axi.err_code = 2'b00;
    env.axi.read_err_percent = 2;
    env.axi.write_err_percent = 4;
    env.sub.read_err_percent = 2;
    env.sub.write_err_percent = 4;
    traffic_random(512, 40);
    wait_idle();
    env.traffic(0);
    env.axi.read_err_percent = 0;
    env.axi.write_err_percent = 0;
    env.sub.read_err_percent = 0;
    env.sub.write_err_percent = 0;
    begin
      logic [31:0] status, info;
      apb_read(REG_ERR_STATUS, status);
      `TB_CHECK("ERR_STATUS after random memory errors", cm_log_status(), status)
      apb_read(REG_ERR_LOG_INFO, info);
      `TB_CHECK("ERR_LOG_INFO VALID after random memory errors", cm_log_status() != 0, info[31])
      if (info[31])
        `TB_ASSERT($sformatf("ERR_LOG_INFO CODE %0d is a memory error", info[3:0]),
                   info[3:0] inside {4'd5, 4'd6})
      clear_errors();
    end
  endtask

  // ------------------------------------------------------------------
  // Partition monitors

  localparam logic [APB_ADDR_W-1:0] REG_MON_TRACKERS = 12'h800;
  localparam logic [APB_ADDR_W-1:0] REG_MON_READS = 12'h840;
  localparam logic [APB_ADDR_W-1:0] REG_MON_WRITES = 12'h880;
  localparam logic [APB_ADDR_W-1:0] REG_MON_CONTROL = 12'h8c0;
  localparam int MON_SNAPSHOT = 1;
  localparam int MON_CLEAR = 2;

  // Each partition gets 256 lines of its own, every one in a filter set of its own, so no
  // back-invalidation (charged to no partition) can happen
  function longint unsigned monitor_k(int part, int j);
    return (longint'(5) << 16) + part * 256 + j;
  endfunction

  // Memory lines read and written per partition, counted by the memory models
  function void memory_counts(output longint reads[NUM_PART], output longint writes[NUM_PART]);
    foreach (reads[p]) begin
      reads[p] = 0;
      writes[p] = 0;
    end
    for (int p = 0; p < NUM_PART; p++)
      for (int j = 0; j < 256; j++) begin
        line_t line = k_line(monitor_k(p, j));
        if (env.axi_build) begin
          if (env.axi.reads_of.exists(line)) reads[p] += env.axi.reads_of[line];
          if (env.axi.writes_of.exists(line)) writes[p] += env.axi.writes_of[line];
        end else begin
          if (env.sub.reads_of.exists(line)) reads[p] += env.sub.reads_of[line];
          if (env.sub.writes_of.exists(line)) writes[p] += env.sub.writes_of[line];
        end
      end
  endfunction

  task check_monitors(string when, int current[NUM_PART], int peak_lo[NUM_PART], int peak_hi[NUM_PART],
                      longint reads[NUM_PART], longint writes[NUM_PART]);
    for (int p = 0; p < NUM_PART; p++) begin
      logic [31:0] value;
      apb_read(REG_MON_TRACKERS + 4 * p, value);
      `TB_CHECK($sformatf("%s: MON_TRACKERS(%0d) current", when, p), current[p], value[6:0])
      `TB_ASSERT($sformatf("%s: MON_TRACKERS(%0d) peak %0d within %0d to %0d", when, p, value[22:16], peak_lo[p],
                           peak_hi[p]), value[22:16] >= peak_lo[p] && value[22:16] <= peak_hi[p])
      apb_read(REG_MON_READS + 4 * p, value);
      `TB_CHECK($sformatf("%s: MON_READS(%0d)", when, p), reads[p], value)
      apb_read(REG_MON_WRITES + 4 * p, value);
      `TB_CHECK($sformatf("%s: MON_WRITES(%0d)", when, p), writes[p], value)
    end
  endtask

  task t_monitors();
    int current[NUM_PART], peak_lo[NUM_PART], peak_hi[NUM_PART], held[NUM_PART];
    longint reads[NUM_PART], writes[NUM_PART], zero[NUM_PART];
    logic [31:0] value;
    logic slverr;
    foreach (zero[p]) zero[p] = 0;

    // Read-only monitors refuse writes, and the control register reads as zero
    apb_write(REG_MON_READS, 32'h1, 1);
    apb_read(REG_MON_CONTROL, value);
    `TB_CHECK("MON_CONTROL reads as zero", 0, value)

    // Partition p holds p % 4 + 1 reads while memory sits on them, and the snapshot shows exactly that
    mem_latency(4000, 4000);
    for (int p = 0; p < NUM_PART; p++) begin
      held[p] = p % 4 + 1;
      for (int i = 0; i < held[p]; i++) env.rn[(p + 16 * i) % NUM_RN].cmd_req(REQ_READ_SHARED, monitor_k(p, i), 0, p);
    end
    cycles(600);
    `TB_CHECK("no retries while the monitors fill", 0, env.sb.retry_acks)
    apb_read(REG_MON_TRACKERS + 4 * 3, value);
    `TB_CHECK("MON_TRACKERS(3) before any snapshot", 0, value)
    apb_write(REG_MON_CONTROL, MON_SNAPSHOT);
    memory_counts(reads, writes);
    for (int p = 0; p < NUM_PART; p++) begin
      current[p] = held[p];
      peak_lo[p] = held[p];
      peak_hi[p] = held[p];
      `TB_CHECK($sformatf("partition %0d reads sent while memory holds them", p), held[p], reads[p])
    end
    check_monitors("memory held", current, peak_lo, peak_hi, reads, writes);

    // After the reads finish the peak stays and the count of trackers falls to zero
    mem_latency(20, 200);
    wait_idle();
    apb_write(REG_MON_CONTROL, MON_SNAPSHOT);
    foreach (current[p]) current[p] = 0;
    check_monitors("after the held reads", current, peak_lo, peak_hi, reads, writes);

    // Clear: line counts to zero and the peak to the current count, seen at the next snapshot
    apb_write(REG_MON_CONTROL, MON_CLEAR);
    apb_write(REG_MON_CONTROL, MON_SNAPSHOT);
    foreach (peak_lo[p]) begin
      peak_lo[p] = 0;
      peak_hi[p] = 0;
    end
    check_monitors("after a clear", current, peak_lo, peak_hi, zero, zero);

    // Random traffic, two requesters per partition on the partition's own lines
    env.clear_stats();
    for (int r = 0; r < NUM_RN; r++) begin
      tb_traffic t = env.rn[r].tr;
      t.enable = 1;
      t.fresh = 0;
      t.pool_base = monitor_k(r % NUM_PART, 0);
      t.pool_size = 24;
      t.pool_stride = 1;
      t.budget = 80;
      t.max_out = 4;
      t.class_mask = 4'b1111;
      t.part_lo = r % NUM_PART;
      t.part_hi = r % NUM_PART;
    end
    env.sub.reads_of.delete();
    env.sub.writes_of.delete();
    env.axi.reads_of.delete();
    env.axi.writes_of.delete();
    wait_idle();
    env.traffic(0);

    // The snapshot still shows the cleared counts until it is taken again
    apb_read(REG_MON_READS + 4 * 5, value);
    `TB_CHECK("MON_READS(5) before the next snapshot", 0, value)
    apb_write(REG_MON_CONTROL, MON_SNAPSHOT);
    memory_counts(reads, writes);
    for (int p = 0; p < NUM_PART; p++) begin
      current[p] = 0;
      // A transaction can outlive its requester's view (a late forwarder response), so the
      // peak is bounded only by the maximum quota here; the held phase above checks it exactly
      peak_lo[p] = 1;
      peak_hi[p] = 84;
      $display("monitors %s: partition %0d read %0d and wrote %0d lines", tb_ctx::variant, p, reads[p], writes[p]);
    end
    check_monitors("after random traffic", current, peak_lo, peak_hi, reads, writes);
    begin
      longint total = 0;
      foreach (writes[p]) total += writes[p];
      `TB_ASSERT("random traffic wrote lines back to memory", total > 0)
    end

    // Both bits at once: the snapshot keeps the counts from before the clear
    apb_write(REG_MON_CONTROL, MON_SNAPSHOT | MON_CLEAR);
    check_monitors("snapshot taken with a clear", current, peak_lo, peak_hi, reads, writes);
    apb_write(REG_MON_CONTROL, MON_SNAPSHOT);
    foreach (peak_lo[p]) begin
      peak_lo[p] = 0;
      peak_hi[p] = 0;
    end
    check_monitors("snapshot after that clear", current, peak_lo, peak_hi, zero, zero);
  endtask

  // partition_flood leaves every maximum bucket at its reset value and memory serves 0.3 lines per
  // cycle, so here the bound holds with room, and the count mostly checks that every line read
  // belongs to the requests of one partition.
  task check_partition_flood_rates();
    longint lines[NUM_PART];
    longint watched;
    int max_rate[NUM_PART], max_depth[NUM_PART];
    stop_rate_watch(lines, watched);
    foreach (max_rate[p]) begin
      max_rate[p] = RESET_MAX_RATE;
      max_depth[p] = RESET_MAX_DEPTH;
    end
    check_rates("partition_flood", lines, watched, max_rate, max_depth);
  endtask

  // ------------------------------------------------------------------
  // A send on a waiter's tokens. Partition LENT_OWNER spends its only token and then sends a
  // ReadUnique that waits for memory. A ReadShared of partition LENT_WAITER joins the line behind
  // it, so the ReadUnique's memory read leaves on the waiter's tokens and is charged to it.

  localparam int LENT_OWNER = 5;
  localparam int LENT_WAITER = 2;

  function longint mem_reads_total();
    longint n = 0;
    if (env.axi_build) foreach (env.axi.reads_of[line]) n += env.axi.reads_of[line];
    else foreach (env.sub.reads_of[line]) n += env.sub.reads_of[line];
    return n;
  endfunction

  task t_lent_tokens();
    longint unsigned spent = (longint'(6) << 16) + 17;
    longint unsigned shared_k = (longint'(6) << 16) + 42;
    longint start, owner_sent, waiter_sent, lent_read;
    longint reads_before, reads_in_window;
    logic [31:0] charged[NUM_PART];
    int max_rate[NUM_PART], max_depth[NUM_PART];
    foreach (max_rate[p]) begin
      max_rate[p] = RESET_MAX_RATE;
      max_depth[p] = RESET_MAX_DEPTH;
    end

    // The owner keeps one whole maximum token and gains the next after 65,536 cycles
    mem_latency(20, 40);
    apb_write(REG_BUCKET_MAX_RATE + 4 * LENT_OWNER, 1);
    apb_write(REG_BUCKET_DEPTH + 4 * LENT_OWNER, 32'h0100);
    max_rate[LENT_OWNER] = 1;
    max_depth[LENT_OWNER] = 1;
    apb_write(REG_MON_CONTROL, MON_CLEAR);
    start = tb_ctx::cycle;
    reads_before = mem_reads_total();

    // The owner's token goes on a line of its own
    env.rn[3].cmd_req(REQ_READ_SHARED, spent, 0, LENT_OWNER);
    wait_idle();
    `TB_CHECK("the owner's first read reached memory on its own token", 1, mem_reads_of(k_line(spent)))

    // Its next read waits, because neither bucket holds a whole token
    env.rn[4].cmd_req(REQ_READ_UNIQUE, shared_k, 0, LENT_OWNER);
    owner_sent = tb_ctx::cycle;
    cycles(600);
    `TB_CHECK("the owner's read waits without tokens", 0, mem_reads_of(k_line(shared_k)))

    // A waiter of another partition joins the line and lends its tokens
    env.rn[9].cmd_req(REQ_READ_SHARED, shared_k, 0, LENT_WAITER);
    waiter_sent = tb_ctx::cycle;
    lent_read = -1;
    for (int i = 0; i < 400 && lent_read < 0; i++) begin
      cycles(1);
      if (mem_reads_of(k_line(shared_k)) != 0) lent_read = tb_ctx::cycle;
    end
    `TB_ASSERT("the owner's read left once the waiter joined its line", lent_read > 0)
    $display("FIGURE lent_tokens %s: owner's read sent %0d cycles after the waiter's request, after %0d cycles without tokens",
             tb_ctx::variant, lent_read - waiter_sent, waiter_sent - owner_sent);
    wait_idle();

    // Charges at the monitors and the memory model
    reads_in_window = mem_reads_total() - reads_before;
    apb_write(REG_MON_CONTROL, MON_SNAPSHOT);
    foreach (charged[p]) apb_read(REG_MON_READS + 4 * p, charged[p]);
    `TB_CHECK("MON_READS of the owner counts its own token's read alone", 1, charged[LENT_OWNER])
    `TB_ASSERT($sformatf("MON_READS of the waiter (%0d) counts the lent read", charged[LENT_WAITER]),
               charged[LENT_WAITER] >= 1)
    begin
      longint sum = 0;
      foreach (charged[p]) sum += charged[p];
      `TB_CHECK("every memory read of the window is charged to one partition", reads_in_window, sum)
      `TB_CHECK("the waiter is charged every read but the owner's own", reads_in_window - 1, charged[LENT_WAITER])
    end

    // No partition beyond its maximum rate times the window plus its depth
    for (int p = 0; p < NUM_PART; p++) begin
      real tokens = real'(max_rate[p]) * real'(tb_ctx::cycle - start) / 65536.0 + real'(max_depth[p]);
      if (charged[p] == 0) continue;
      $display("lent_tokens %s: partition %0d charged %0d lines in %0d cycles, %0.2f tokens at its maximum",
               tb_ctx::variant, p, charged[p], tb_ctx::cycle - start, tokens);
      if (real'(charged[p]) > tokens)
        tb_ctx::fail($sformatf("partition %0d charged %0d memory lines in %0d cycles, above its maximum of %0.2f tokens",
                               p, charged[p], tb_ctx::cycle - start, tokens));
      tb_ctx::checks++;
    end
  endtask

  // partition_flood with the flood partitions' maximum rates summing to less than memory serves,
  // so the maximum buckets bind. We count lines over the flood phase only.
  task check_flood_max_rates(longint binv_before);
    longint lines[NUM_PART];
    longint watched;
    int max_rate[NUM_PART], max_depth[NUM_PART];
    longint binv_now = 0;
    stop_rate_watch(lines, watched);
    foreach (env.sb.binv_snoops[line]) binv_now += env.sb.binv_snoops[line];

    // Without back-invalidation no head is sent from level 1, so nothing is owed
    if (binv_now == binv_before) foreach (rate_owed[p]) rate_owed[p] = 0;
    $display("partition_flood_max_rate %s: %0d back-invalidation snoops in the window", tb_ctx::variant,
             binv_now - binv_before);
    foreach (max_rate[p]) begin
      max_rate[p] = p == 0 ? RESET_MAX_RATE : FLOOD_MAX_RATE;
      max_depth[p] = p == 0 ? RESET_MAX_DEPTH : FLOOD_MAX_DEPTH;
    end
    check_rates("partition_flood_max_rate", lines, watched, max_rate, max_depth);
    for (int p = 1; p < NUM_PART; p++) begin
      real tokens = real'(FLOOD_MAX_RATE) * real'(watched) / 65536.0 + real'(FLOOD_MAX_DEPTH);
      $display("FIGURE partition_flood_max_rate %s partition %0d: %0d memory lines in %0d cycles, %0.1f tokens at its maximum",
               tb_ctx::variant, p, lines[p], watched, tokens);
      `TB_ASSERT($sformatf("partition %0d read memory", p), lines[p] > 0)
    end
  endtask

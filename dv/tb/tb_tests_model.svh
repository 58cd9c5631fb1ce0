// Broadcast lookups: hits on the line's own entry, the non-copyback writes, and a broadcast
// read's memory write behind a retried request

  // Memory writes of a line seen by whichever memory model runs
  function longint mem_writes_of(longint unsigned k);
    line_t line = k_line(k);
    if (env.axi_build) return env.axi.writes_of.exists(line) ? env.axi.writes_of[line] : 0;
    return env.sub.writes_of.exists(line) ? env.sub.writes_of[line] : 0;
  endfunction

  // Fill the poisoned-way table with four double errors and overflow it with a fifth, each
  // found by a ReadShared of its own line, which is then flushed
  task overflow_poison_table(longint unsigned base);
    int way;
    for (int i = 0; i < 5; i++) begin
      flip_filter_way(base + i, 0, way);
      env.rn[(3 * i + 2) % NUM_RN].cmd_req(REQ_READ_SHARED, base + i);
      wait_idle();

      // The log entry of the fifth is not given exactly, so only the first four are checked
      if (i < 4) begin
        `TB_CHECK($sformatf("poisoned way %0d: error status", i), 1 << ERR_SF_UNCORRECTABLE, cm_log_status())
        check_one_error();
      end else begin
        clear_errors();
      end
      flush_line(base + i);
    end
  endtask

  // ------------------------------------------------------------------
  // Requests after the overflow on lines whose entries were written before it. Each lookup
  // hits its entry and broadcasts, writes nothing, and its update, where its class sends one,
  // writes the holders that the responses show. The filter checkpoint of every wait_idle
  // compares that entry with the model.

  typedef struct {
    req_op_e op;
    int hold;
    int own;
    logic [63:0] mask;
    logic [1:0] err;
  } hit_case_t;

  hit_case_t hit_cases[$];

  function void hit_case(req_op_e op, int hold, int own = OWN_NONE, logic [63:0] mask = '1,
                         logic [1:0] err = '0);
    hit_case_t c;
    c.op = op;
    c.hold = hold;
    c.own = own;
    c.mask = mask;
    c.err = err;
    hit_cases.push_back(c);
  endfunction

  task t_broadcast_overflow_hit();
    longint unsigned base = 99000;
    longint unsigned first = base + 16;
    logic [31:0] value;
    longint start;
    int r_of[$], q_of[$], helper_of[$];

    mem_latency(20, 80);
    hit_cases.delete();
    hit_case(REQ_READ_SHARED, HOLD_UD);
    hit_case(REQ_READ_ONCE, HOLD_UC);
    hit_case(REQ_READ_CLEAN, HOLD_SHARED);
    hit_case(REQ_READ_NOT_SHARED_DIRTY, HOLD_UDP);
    hit_case(REQ_READ_SHARED, HOLD_NONE, OWN_NONE);
    hit_case(REQ_READ_UNIQUE, HOLD_SD);
    hit_case(REQ_READ_NO_SNP, HOLD_UD);
    hit_case(REQ_CLEAN_UNIQUE, HOLD_SD, OWN_SHARER);
    hit_case(REQ_MAKE_UNIQUE, HOLD_SHARED);
    hit_case(REQ_CLEAN_INVALID, HOLD_UD);
    hit_case(REQ_MAKE_INVALID, HOLD_SHARED);
    hit_case(REQ_WRITE_UNIQUE_FULL, HOLD_UD);
    hit_case(REQ_WRITE_UNIQUE_PTL, HOLD_UDP, OWN_NONE, 64'h0000_00ff_ff00_00f0);
    hit_case(REQ_EVICT, HOLD_SD, OWN_SHARER);
    hit_case(REQ_READ_SHARED, HOLD_UD, OWN_NONE, '1, 2'b10);
    hit_case(REQ_CLEAN_UNIQUE, HOLD_SD, OWN_SHARER, '1, 2'b01);

    // Holders first, while the filter still records them. A stale bit stands in for the
    // line of HOLD_NONE, so that it has an entry too.
    foreach (hit_cases[i]) begin
      hit_case_t c = hit_cases[i];
      int r = (i + 3) % NUM_RN;
      int q = (i + 11) % NUM_RN;
      int helper = c.own == OWN_SHARER ? r : (i + 19) % NUM_RN;
      r_of.push_back(r);
      q_of.push_back(q);
      helper_of.push_back(helper);
      set_holders(first + i, q, helper, c.hold == HOLD_NONE ? HOLD_STALE : c.hold);
    end

    overflow_poison_table(base);
    apb_read(REG_SF_STATUS, value);
    `TB_CHECK("SF_STATUS after the overflow", 32'h3, value)

    foreach (hit_cases[i]) begin
      hit_case_t c = hit_cases[i];
      longint unsigned k = first + i;
      int r = r_of[i], q = q_of[i], helper = helper_of[i];
      int probe = (i + 27) % NUM_RN;
      int q_before = env.rn[q].state(k_line(k));
      int helper_before = env.rn[helper].state(k_line(k));
      int r_before = env.rn[r].state(k_line(k));
      bit dirty = q_before inside {ST_UD, ST_SD, ST_UDP};
      longint hits = cm_bcast_hits();
      longint followups = cm_followups();
      string what = $sformatf("%s hitting its entry after the overflow, %s holders", c.op.name(), hold_name(c.hold));
      if (c.own == OWN_SHARER) what = {what, ", R an SC sharer"};
      if (c.err != 0) what = {what, $sformatf(", snoop error on beats %b", c.err)};

      if (c.err != 0) env.rn[q].snoop_err_beats[k_line(k)] = c.err;
      env.rn[r].cmd_req(c.op, k, i % NUM_CLASS, i % NUM_PART, 6, 0, 0, c.mask);
      wait_idle();
      `TB_CHECK({what, ": broadcast lookups that hit an entry"}, hits + 1, cm_bcast_hits())

      // A lost dirty line takes every copy made from it. R was sent its line with DERR and
      // dropped it, and a CleanUnique's R takes UCE.
      if (c.err != 0) begin
        `TB_CHECK({what, ": follow-up rounds"}, followups + 1, cm_followups())
        `TB_CHECK({what, ": armed snoop error used"}, 0, env.rn[q].snoop_err_beats.size())
        expect_state(r, k, c.op == REQ_CLEAN_UNIQUE ? ST_UCE : ST_I);
        expect_state(q, k, ST_I);
        `TB_CHECK({what, ": error status"}, 1 << ERR_SNOOP, cm_log_status())
        check_one_error();
      end else begin
        expect_state(r, k, broadcast_requester_after(c.op, r_before, dirty));
        expect_state(q, k, broadcast_holder_after(c.op, q_before));
        if (helper != r) expect_state(helper, k, broadcast_holder_after(c.op, helper_before));
        `TB_CHECK({what, ": error status"}, 0, cm_log_status())
      end

      // The probe's ReadUnique broadcasts again and takes every copy
      probe_unique(k, probe, '{r, q, helper});
      flush_line(k);
    end
    $display("%s: %0d broadcast lookups hit their entry", tb_ctx::test, cm_bcast_hits());

    // Flush, reinitialize, and read every line back against the model
    for (int i = 0; i < 5; i++) flush_line(base + i);
    foreach (hit_cases[i]) flush_line(first + i);
    start = tb_ctx::cycle;
    apb_write(REG_SF_REINIT, 1);
    tb_ctx::model(cm_sf_reinit());
    do begin
      cycles(64);
      apb_read(REG_SF_STATUS, value);
      if (tb_ctx::cycle - start > 5000) tb_ctx::fail("filter reinitialization did not finish within 5000 cycles");
    end while (!value[0]);
    `TB_CHECK("SF_STATUS after the reinitialization", 32'h1, value)
    foreach (hit_cases[i]) check_line(first + i, i + 5);
  endtask

  // ------------------------------------------------------------------
  // WriteUnique on a broadcast lookup: after R's data every other requester gets the usual
  // snoop, and snooped dirty bytes merge under R's. WriteNoSnp uses no filter state, so it runs
  // as it always does in a set with a poisoned way.

  task t_broadcast_write_unique();
    longint unsigned k = 99200;
    int n = 0;
    logic [31:0] count_before, count_after;
    mem_latency(20, 80);
    require_built(REQ_WRITE_UNIQUE_FULL);
    require_built(REQ_WRITE_NO_SNP_FULL);
    hit_cases.delete();
    hit_case(REQ_WRITE_UNIQUE_FULL, HOLD_UD);
    hit_case(REQ_WRITE_UNIQUE_FULL, HOLD_SHARED);
    hit_case(REQ_WRITE_UNIQUE_FULL, HOLD_NONE);
    hit_case(REQ_WRITE_UNIQUE_PTL, HOLD_UD, OWN_NONE, 64'h0000_0000_ffff_0000);
    hit_case(REQ_WRITE_UNIQUE_PTL, HOLD_UDP, OWN_NONE, 64'hf000_0000_0000_00ff);
    hit_case(REQ_WRITE_UNIQUE_PTL, HOLD_SD, OWN_NONE, 64'h00ff_00ff_00ff_00ff);
    hit_case(REQ_WRITE_UNIQUE_PTL, HOLD_UC, OWN_NONE, 64'h8000_0000_0000_0001);
    hit_case(REQ_WRITE_UNIQUE_PTL, HOLD_NONE, OWN_NONE, 64'h0f0f_0f0f_0000_0000);
    hit_case(REQ_WRITE_UNIQUE_FULL, HOLD_UD, OWN_NONE, '1, 2'b01);
    hit_case(REQ_WRITE_UNIQUE_PTL, HOLD_UDP, OWN_NONE, 64'h0000_ffff_0000_0000, 2'b10);

    foreach (hit_cases[i]) begin
      hit_case_t c = hit_cases[i];
      int r = (n + 2) % NUM_RN;
      int q = (n + 9) % NUM_RN;
      int helper = (n + 17) % NUM_RN;
      int probe = (n + 25) % NUM_RN;
      int way;
      longint followups = cm_followups();
      longint writes;
      string what = $sformatf("%s on a broadcast lookup, %s holders", c.op.name(), hold_name(c.hold));
      if (c.err != 0) what = {what, $sformatf(", snoop error on beats %b", c.err)};

      set_holders(k, q, helper, c.hold);
      apb_read(REG_SF_UNCORRECTABLE, count_before);
      flip_filter_way(k, c.hold != HOLD_NONE, way);
      if (c.err != 0) env.rn[q].snoop_err_beats[k_line(k)] = c.err;
      writes = mem_writes_of(k);
      env.rn[r].cmd_req(c.op, k, n % NUM_CLASS, n % NUM_PART, 6, 0, 0, c.mask);
      wait_idle();

      expect_state(r, k, ST_I);
      expect_state(q, k, ST_I);
      expect_state(helper, k, ST_I);
      `TB_CHECK({what, ": memory writes"}, writes + (c.err == 0), mem_writes_of(k))
      `TB_CHECK({what, ": follow-up rounds"}, followups, cm_followups())
      if (c.err != 0) `TB_CHECK({what, ": armed snoop error used"}, 0, env.rn[q].snoop_err_beats.size())
      apb_read(REG_SF_UNCORRECTABLE, count_after);
      `TB_CHECK({what, ": SF_UNCORRECTABLE_COUNT"}, count_before + 1, count_after)
      `TB_CHECK({what, ": error status"}, (1 << ERR_SF_UNCORRECTABLE) | (c.err != 0 ? 1 << ERR_SNOOP : 0),
                cm_log_status())
      check_one_error();

      probe_unique(k, probe, '{r, q, helper});
      poison_clear(k, way, what);
      check_line(k, n + 5);
      check_one_error();
      k++;
      n++;
    end

    // WriteNoSnp to a line nobody caches, in a set whose poisoned way a ReadShared of another
    // line found
    for (int i = 0; i < 2; i++) begin
      req_op_e op = i == 0 ? REQ_WRITE_NO_SNP_FULL : REQ_WRITE_NO_SNP_PTL;
      longint unsigned other = k + SF_SETS;
      int r = (n + 4) % NUM_RN;
      int way;
      longint writes;
      string what = $sformatf("%s in a set with a poisoned way", op.name());
      flip_filter_way(k, 0, way);
      env.rn[(n + 12) % NUM_RN].cmd_req(REQ_READ_SHARED, other);
      wait_idle();
      `TB_CHECK({what, ": error status after the poisoning read"}, 1 << ERR_SF_UNCORRECTABLE, cm_log_status())
      check_one_error();
      flush_line(other);
      writes = mem_writes_of(k);
      env.rn[r].cmd_req(op, k, n % NUM_CLASS, n % NUM_PART, 6, 0, 0,
                        op == REQ_WRITE_NO_SNP_FULL ? '1 : 64'h00f0_0000_0f00_ff00);
      wait_idle();
      `TB_CHECK({what, ": memory writes"}, writes + 1, mem_writes_of(k))
      `TB_CHECK({what, ": error status"}, 0, cm_log_status())
      poison_clear(k, way, what);
      check_line(k, n + 7);
      check_line(other, n + 9);
      check_one_error();
      k++;
      n++;
    end
  endtask

  // ------------------------------------------------------------------
  // A broadcast ReadShared writes the owner's dirty line to memory before its CompData, while
  // an older ReadShared of the same line from another requester has been retried and its
  // RetryAck still waits for a TXRSP credit. The memory write is the first message of the read
  // that the model sees, and it must go to the read, not to the retried request.

  task t_broadcast_write_behind_retry();
    longint unsigned k = 99400;
    int q = 4, r = 12, x = 19, slow = 1, reader = 7, evictor = 9;
    int part = 11, cls = 2;
    int way;
    longint retries, writes, start;
    logic [31:0] count_before, count_after;
    string what = "broadcast ReadShared behind a retried ReadShared";

    // The mesh hands out one TXRSP and two TXDAT credits, so that the home can be left with none
    env.mesh.tx_pool_size[CH_RSP] = 1;
    env.mesh.tx_pool_size[CH_DAT] = 2;
    system_reset(8);
    wait_filter_init(0);
    mem_latency(20, 60);
    make_holder(q, q, k, ST_UD);
    make_holder(q, q, k + 2, ST_UD);
    make_holder(evictor, evictor, k + 3, ST_UC);

    // Partition 11 is capped at one ID, which a slow read of another line holds
    apb_write(REG_QUOTA_MAX + 4 * part, 1);
    mem_latency(3000, 3000);
    env.rn[slow].cmd_req(REQ_READ_NO_SNP, k + 1, cls, part);
    cycles(40);

    // The line's own entry takes a double error, so R's lookup broadcasts
    apb_read(REG_SF_UNCORRECTABLE, count_before);
    flip_filter_way(k, 1, way);

    // Spend the home's TXDAT credits on a ReadUnique served from the buffer, and its TXRSP
    // credit on the Comp of an Evict
    env.mesh.withhold[CH_DAT] = 1;
    env.rn[reader].cmd_req(REQ_READ_UNIQUE, k + 2);
    wait_rn(reader);
    `TB_CHECK({what, ": TXDAT credits left at the home"}, 0, env.mesh.home_credits[CH_DAT])
    env.mesh.withhold[CH_RSP] = 1;
    env.rn[evictor].cmd_req(REQ_EVICT, k + 3);
    wait_rn(evictor);
    `TB_CHECK({what, ": TXRSP credits left at the home"}, 0, env.mesh.home_credits[CH_RSP])

    // X is retried and its RetryAck waits, then R reads and its CompData waits
    retries = env.sb.retries[cls];
    env.rn[x].cmd_req(REQ_READ_SHARED, k, cls, part);
    cycles(40);
    writes = mem_writes_of(k);
    env.rn[r].cmd_req(REQ_READ_SHARED, k);
    start = tb_ctx::cycle;
    while (mem_writes_of(k) == writes) begin
      @(negedge vif.clk);
      if (tb_ctx::cycle - start > 2000) tb_ctx::fail({what, ": no memory write while CompData was held"});
    end
    `TB_CHECK({what, ": RetryAcks on TXRSP before the memory write"}, retries, env.sb.retries[cls])
    `TB_CHECK({what, ": R's read is still outstanding at the memory write"}, 1, env.rn[r].ot.size())
    `TB_CHECK({what, ": X's read is still outstanding at the memory write"}, 1, env.rn[x].ot.size())
    cycles(20);
    env.mesh.withhold[CH_RSP] = 0;
    env.mesh.withhold[CH_DAT] = 0;
    mem_latency(20, 60);
    wait_idle();

    `TB_CHECK({what, ": RetryAcks"}, retries + 1, env.sb.retries[cls])
    expect_state(q, k, ST_SC);
    expect_state(r, k, ST_SC);
    expect_state(x, k, ST_SC);
    apb_read(REG_SF_UNCORRECTABLE, count_after);
    `TB_CHECK({what, ": SF_UNCORRECTABLE_COUNT"}, count_before + 1, count_after)
    `TB_CHECK({what, ": error status"}, 1 << ERR_SF_UNCORRECTABLE, cm_log_status())
    check_one_error();
    apb_write(REG_QUOTA_MAX + 4 * part, 84);
    poison_clear(k, way, what);
    check_line(k, 23);
    for (int i = 1; i < 4; i++) begin
      flush_line(k + i);
      check_line(k + i, 23 + i);
    end
  endtask

  // ------------------------------------------------------------------
  // CleanShared to a UD owner that passes its line with an error and keeps UC. The owner then
  // gives up its data, takes UCE and stores part of the line before the follow-up reaches it,
  // so the follow-up returns partial dirty data, and memory takes exactly those bytes.

  task t_lost_dirty_partial_followup();
    logic [1:0] beats[2] = '{2'b11, 2'b01};
    logic [63:0] masks[2] = '{64'h0000_00ff_ff00_0f0f, 64'hf000_0000_0000_0001};
    longint unsigned k = 99600;
    int q = 6, r = 21;
    foreach (beats[b]) begin
      longint followups = cm_followups();
      longint writes;
      string what = $sformatf("CleanShared, UD owner stores part of its UCE line before the follow-up, bad beats %b",
                              beats[b]);
      make_holder(q, q, k, ST_UD);
      env.rn[q].snoop_err_beats[k_line(k)] = beats[b];
      env.rn[q].partial_store_after_snoop[k_line(k)] = masks[b];
      writes = mem_writes_of(k);
      env.rn[r].cmd_req(REQ_CLEAN_SHARED, k);
      wait_idle();
      `TB_CHECK({what, ": follow-up rounds"}, followups + 1, cm_followups())
      `TB_CHECK({what, ": armed errors and store used"}, 0,
                env.rn[q].snoop_err_beats.size() + env.rn[q].partial_store_after_snoop.size())
      `TB_CHECK({what, ": memory writes"}, writes + 1, mem_writes_of(k))
      expect_state(q, k, ST_I);
      expect_state(r, k, ST_I);
      `TB_CHECK({what, ": error status"}, 1 << ERR_SNOOP, cm_log_status())
      check_one_error();
      check_line(k, 9);
      k++;
    end
  endtask

  // ------------------------------------------------------------------
  // Random traffic on a few lines that UDP owners keep, with more snoop errors, so that a
  // reader loses the owner's dirty line, drops the line it was sent with DERR, and later reads
  // the line again

  task random_lost_reread_phase();
    traffic_random(4, 100);
    mix_all_classes();
    for (int r = 0; r < NUM_RN; r++) begin
      tb_traffic t = env.rn[r].tr;
      t.pool_base = 5 << 16;
      t.w_to_uce = 8;
      t.w_store = 6;
      t.w_read_unique = 4;
      t.w_read_shared = 6;
      t.w_read_clean = 3;
      t.w_read_not_shared_dirty = 3;
      t.atomic_percent = 0;
      t.w_no_snp_pool = 0;
      env.rn[r].snoop_err_percent = 20;
    end
    wait_idle();
    env.traffic(0);
    random_errors(1);
  endtask

  task print_lost_rereads();
    longint dropped = 0;
    for (int r = 0; r < NUM_RN; r++) dropped += env.rn[r].derr_dropped;
    $display("%s: %0d clean lines received with DERR and dropped, %0d lost dirty lines read again by the requester that was sent them",
             tb_ctx::test, dropped, cm_lost_rereads());
  endtask

// Tests of the dataless requests, the non-copyback writes and the exclusives

  // A test of a request class that this release does not build cannot run, so it fails
  function void require_built(req_op_e op);
    if (!req_supported(op))
      tb_ctx::fail($sformatf("%s is not built in this release, so this test cannot run", op.name()));
  endfunction

  // Wait until one requester has nothing queued or outstanding
  task wait_rn(int r, longint limit = 50000);
    longint start = tb_ctx::cycle;
    while (env.rn[r].ot.size() != 0 || env.rn[r].cmds.size() != 0 || env.rn[r].held.size() != 0) begin
      @(negedge vif.clk);
      if (tb_ctx::cycle - start > limit)
        tb_ctx::fail($sformatf("requester %0d still has %0d requests outstanding after %0d cycles", r,
                               env.rn[r].ot.size(), limit));
    end
  endtask

  // Reads by two other requesters check memory and the coherent value, then the line is left clean
  task check_line(longint unsigned k, int first);
    env.rn[first % NUM_RN].cmd_req(REQ_READ_NO_SNP, k);
    env.rn[(first + 1) % NUM_RN].cmd_req(REQ_READ_SHARED, k);
    wait_idle();
    drop_copy((first + 1) % NUM_RN, k);
  endtask

  // Every requester with a copy of the line writes it back or drops it
  task flush_line(longint unsigned k);
    for (int r = 0; r < NUM_RN; r++) begin
      int st = env.rn[r].state(k_line(k));
      if (st inside {ST_UD, ST_SD}) env.rn[r].cmd_req(REQ_WRITE_BACK_FULL, k);
      else if (st == ST_UDP) env.rn[r].cmd_req(REQ_WRITE_BACK_PTL, k);
      else if (st != ST_I) env.rn[r].cmd_simple(tb_rn::CMD_DROP, k);
    end
    wait_idle();
  endtask

  // Holders of a line before the request under test: none, a stale presence bit, one owner in
  // each unique state, an SD owner beside an SC sharer, or two SC sharers
  localparam int HOLD_NONE = 0;
  localparam int HOLD_STALE = 1;
  localparam int HOLD_UC = 2;
  localparam int HOLD_UD = 3;
  localparam int HOLD_UDP = 4;
  localparam int HOLD_UCE = 5;
  localparam int HOLD_SD = 6;
  localparam int HOLD_SHARED = 7;
  localparam int HOLDS = 8;

  function string hold_name(int h);
    string names[HOLDS] = '{"none", "stale", "UC", "UD", "UDP", "UCE", "SD+SC", "SC+SC"};
    return names[h];
  endfunction

  task set_holders(longint unsigned k, int q, int helper, int h);
    case (h)
      HOLD_STALE: make_holder(q, helper, k, ST_I);
      HOLD_UC: make_holder(q, helper, k, ST_UC);
      HOLD_UD: make_holder(q, helper, k, ST_UD);
      HOLD_UDP: make_holder(q, helper, k, ST_UDP);
      HOLD_UCE: make_holder(q, helper, k, ST_UCE);
      HOLD_SD: make_holder(q, helper, k, ST_SD);
      HOLD_SHARED: begin
        env.rn[q].cmd_req(REQ_READ_SHARED, k);
        wait_idle();
        env.rn[helper].cmd_req(REQ_READ_SHARED, k);
        wait_idle();
        expect_state(q, k, ST_SC);
      end
      default: ;
    endcase
  endtask

  // ------------------------------------------------------------------
  // Every field of every response, per opcode

  localparam longint unsigned NO_SNP_LINES = 6 << 16;

  task t_opcode_fields(req_op_e op);
    longint unsigned k = 40000 + 1000 * longint'(op);
    int n = 0;
    bit writes = req_kind(op) == KIND_WRITE;
    bit no_snp = op inside {REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL};
    bit ptl = op inside {REQ_WRITE_NO_SNP_PTL, REQ_WRITE_UNIQUE_PTL};
    require_built(op);
    env.sub.read_lat_min = 20;
    env.sub.read_lat_max = 80;

    // Against every holder, in every class and several partitions
    if (no_snp) k = NO_SNP_LINES + 1000 * longint'(op);
    for (int h = 0; h < HOLDS; h++) begin
      int r = n % NUM_RN;
      int q = (n + 7) % NUM_RN;
      int helper = (n + 13) % NUM_RN;
      int cls = n % NUM_CLASS;
      int part = (3 * n) % NUM_PART;
      if (no_snp && h != HOLD_NONE) continue;
      case (op)
        REQ_CLEAN_UNIQUE: begin
          // R needs SC or SD: a sharer beside each holder that leaves it one, or the SD owner itself
          if (h inside {HOLD_UDP, HOLD_UCE}) continue;
          set_holders(k, q, helper, h);
          if (h == HOLD_SD) r = q;
          else begin
            env.rn[r].cmd_req(REQ_READ_SHARED, k);
            wait_idle();
          end
          // Alone, R reads UC, so a second reader shares the line and evicts again
          if (h == HOLD_NONE) begin
            env.rn[helper].cmd_req(REQ_READ_SHARED, k);
            wait_idle();
            env.rn[helper].cmd_req(REQ_EVICT, k);
            wait_idle();
          end
          `TB_ASSERT($sformatf("requester %0d holds SC or SD before CleanUnique", r),
                     env.rn[r].state(k_line(k)) inside {ST_SC, ST_SD})
        end
        REQ_MAKE_UNIQUE: begin
          set_holders(k, q, helper, h);
          // From SC beside an owner, and from I otherwise
          if (h inside {HOLD_UC, HOLD_UD}) begin
            env.rn[r].cmd_req(REQ_READ_SHARED, k);
            wait_idle();
          end
        end
        REQ_CLEAN_SHARED: begin
          set_holders(k, q, helper, h);
          // R is the clean owner itself once, with the holder dropped
          if (h == HOLD_UC) r = q;
        end
        default: set_holders(k, q, helper, h);
      endcase
      if (writes) begin
        int size = 6;
        int offset = 0;
        logic [63:0] mask = '1;
        if (ptl) begin
          size = n % 7;
          offset = (29 * n) % 64 & ~((1 << size) - 1);
          mask = size == 6 ? 64'h00ff_0f00_0000_f0f0 : '1;
        end
        env.rn[r].cmd_req(op, k, cls, part, size, offset, 0, mask);
      end else begin
        env.rn[r].cmd_req(op, k, cls, part);
      end
      wait_idle();
      if (op == REQ_MAKE_UNIQUE) expect_state(r, k, ST_UD);
      if (op == REQ_CLEAN_UNIQUE) `TB_ASSERT("CleanUnique leaves UC or UD", env.rn[r].state(k_line(k)) inside {ST_UC, ST_UD})
      if (op inside {REQ_CLEAN_INVALID, REQ_MAKE_INVALID, REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL})
        for (int i = 0; i < NUM_RN; i++) expect_state(i, k, ST_I);
      flush_line(k);
      check_line(k, n + 20);
      k++;
      n++;
    end

    // Partial writes of every size and a beat with no byte enabled
    if (ptl) begin
      for (int size = 0; size <= 6; size++) begin
        int offset = (64 - (1 << size)) & 8'h2c;
        offset = offset & ~((1 << size) - 1);
        env.rn[n % NUM_RN].cmd_req(op, k, n % NUM_CLASS, n % NUM_PART, size, offset, 0, '1);
        wait_idle();
        check_line(k, n + 3);
        n++;
      end
      env.rn[n % NUM_RN].cmd_req(op, k, 0, 0, 6, 0, 0, 64'hffff_0000_0000_0000);
      wait_idle();
      check_line(k, n + 3);
      k++;
      n++;
    end

    // Bad write data: nothing is written, Comp carries NDERR, and an owner keeps its dirty line
    if (writes) begin
      if (!no_snp) make_holder(12, 12, k, ST_UD);
      env.rn[2].wr_data_err = 1;
      env.rn[2].cmd_req(op, k, 1, 5, 6, 0, 0, 64'h0000_0000_ffff_ffff);
      wait_idle();
      if (!no_snp) expect_state(12, k, ST_UD);
      flush_line(k);
      check_line(k, 6);
      k++;
    end

    // Snoop answers with an error
    if (!no_snp) snoop_error_cases(op, k);

    // Exclusive pass and fail
    if (op == REQ_CLEAN_UNIQUE) excl_clean_unique_cases(k);
    if (no_snp) excl_write_no_snp_cases(op, k);

    // Retried, then sent on a credit
    retry_path(op, k + 40);

    // Malformed forms
    malformed_forms(op, k + 60);
  endtask

  // One snooped holder answers with an error: NDERR on a dataless response, or DERR on the
  // given beats of snoop data. The model gives R's response and the value the line keeps.
  task snoop_error_case(req_op_e op, longint unsigned k, int r, int armed, logic [1:0] beats,
                        int after_armed, int after_r);
    env.rn[armed].snoop_err_beats[k_line(k)] = beats;
    if (req_kind(op) == KIND_WRITE) env.rn[r].cmd_req(op, k, 2, 7, 6, 0, 0, 64'h00ff_0000_ff00_0f0f);
    else env.rn[r].cmd_req(op, k, 2, 7);
    wait_idle();
    `TB_CHECK($sformatf("%s: armed snoop error used by requester %0d", op.name(), armed), 0,
              env.rn[armed].snoop_err_beats.size())
    expect_state(armed, k, after_armed);
    expect_state(r, k, after_r);
    check_one_error();
    flush_line(k);
    check_line(k, r + 5);
  endtask

  task snoop_error_cases(req_op_e op, inout longint unsigned k);
    int q = 7, helper = 13, r = 20;
    case (op)
      REQ_CLEAN_UNIQUE: begin
        // From SC beside an SC sharer, and from SD beside one
        set_holders(k, r, helper, HOLD_SHARED);
        snoop_error_case(op, k, r, helper, 2'b11, ST_I, ST_UC);
        k++;
        make_holder(r, helper, k, ST_SD);
        snoop_error_case(op, k, r, helper, 2'b11, ST_I, ST_UD);
        k++;
      end
      REQ_MAKE_UNIQUE: begin
        make_holder(q, q, k, ST_UD);
        snoop_error_case(op, k, r, q, 2'b11, ST_I, ST_UD);
        k++;
        set_holders(k, q, helper, HOLD_SHARED);
        snoop_error_case(op, k, r, helper, 2'b11, ST_I, ST_UD);
        k++;
      end
      REQ_CLEAN_SHARED: begin
        make_holder(q, q, k, ST_UC);
        snoop_error_case(op, k, r, q, 2'b11, ST_UC, ST_I);
        k++;
      end
      REQ_CLEAN_INVALID, REQ_WRITE_UNIQUE_PTL: begin
        // Dirty data with a bad beat is lost, so the line keeps its value in memory
        logic [1:0] beats[2] = '{2'b01, 2'b10};
        foreach (beats[b]) begin
          make_holder(q, q, k, ST_UD);
          snoop_error_case(op, k, r, q, beats[b], ST_I, ST_I);
          k++;
        end
        make_holder(q, q, k, ST_UDP);
        snoop_error_case(op, k, r, q, 2'b10, ST_I, ST_I);
        k++;
        set_holders(k, q, helper, HOLD_SHARED);
        snoop_error_case(op, k, r, helper, 2'b11, ST_I, ST_I);
        k++;
      end
      REQ_MAKE_INVALID, REQ_WRITE_UNIQUE_FULL: begin
        make_holder(q, q, k, ST_UD);
        snoop_error_case(op, k, r, q, 2'b11, ST_I, ST_I);
        k++;
        set_holders(k, q, helper, HOLD_SHARED);
        snoop_error_case(op, k, r, q, 2'b11, ST_I, ST_I);
        k++;
      end
      default: ;
    endcase
  endtask

  task excl_clean_unique_cases(inout longint unsigned k);
    // Pass from SC, with the monitor set by each exclusive read
    req_op_e reads[3] = '{REQ_READ_SHARED, REQ_READ_CLEAN, REQ_READ_NOT_SHARED_DIRTY};
    foreach (reads[i]) begin
      make_holder(9, 9, k, ST_UD);
      env.rn[4].cmd_req(reads[i], k, 1, 2, 6, 0, 1);
      wait_idle();
      expect_state(4, k, ST_SC);
      `TB_CHECK("monitor of requester 4 after an exclusive read", longint'(k_line(k)), cm_monitor(4))
      env.rn[4].cmd_req(REQ_CLEAN_UNIQUE, k, 2, 3, 6, 0, 1);
      wait_idle();
      `TB_CHECK("exclusive CleanUnique RespErr", RESPERR_EXOK, env.rn[4].last_excl)
      expect_state(4, k, ST_UC);
      flush_line(k);
      check_line(k, 11);
      k++;
    end

    // Fail from SC and from SD after the monitor moved to another line, copy kept
    for (int from_sd = 0; from_sd < 2; from_sd++) begin
      if (from_sd) make_holder(5, 12, k, ST_SD);
      else begin
        make_holder(12, 12, k, ST_UC);
        env.rn[5].cmd_req(REQ_READ_SHARED, k, 0, 0, 6, 0, 1);
        wait_idle();
      end
      env.rn[5].cmd_req(REQ_READ_SHARED, k + 500, 0, 0, 6, 0, 1);
      wait_idle();
      env.rn[5].cmd_req(REQ_CLEAN_UNIQUE, k, 3, 4, 6, 0, 1);
      wait_idle();
      `TB_CHECK("exclusive CleanUnique with a lost monitor RespErr", RESPERR_OK, env.rn[5].last_excl)
      expect_state(5, k, from_sd ? ST_SD : ST_SC);
      expect_state(12, k, ST_SC);
      flush_line(k);
      flush_line(k + 500);
      check_line(k, 14);
      k++;
    end
  endtask

  task excl_write_no_snp_cases(req_op_e op, inout longint unsigned k);
    logic [63:0] mask = op == REQ_WRITE_NO_SNP_FULL ? '1 : 64'h0f0f_0000_ffff_0001;
    // Pass
    env.rn[6].cmd_req(REQ_READ_NO_SNP, k, 0, 0, 6, 0, 1);
    env.rn[6].cmd_req(op, k, 1, 1, 6, 0, 1, mask);
    wait_idle();
    `TB_CHECK("exclusive WriteNoSnp RespErr", RESPERR_EXOK, env.rn[6].last_excl)
    check_line(k, 2);
    k++;

    // Fail: another requester's write clears the monitor, and nothing is written
    env.rn[6].cmd_req(REQ_READ_NO_SNP, k, 0, 0, 6, 0, 1);
    wait_idle();
    env.rn[8].cmd_req(op, k, 0, 0, 6, 0, 0, mask);
    wait_idle();
    env.rn[6].cmd_req(op, k, 2, 2, 6, 0, 1, mask);
    wait_idle();
    `TB_CHECK("exclusive WriteNoSnp with a lost monitor RespErr", RESPERR_OK, env.rn[6].last_excl)
    check_line(k, 2);
    k++;
  endtask

  // A partition capped at one ID that a slow read holds: the request is retried and then
  // sent on its credit with AllowRetry 0
  task retry_path(req_op_e op, longint unsigned k);
    int part = 11;
    int cls = 2;
    longint retries = env.sb.retries[cls];
    longint grants = env.sb.grants[cls];
    bit no_snp = op inside {REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL};
    int r = 10;
    if (no_snp) k = NO_SNP_LINES + 900 + longint'(op);
    case (op)
      REQ_CLEAN_UNIQUE: make_holder(r, 4, k, ST_SD);
      REQ_CLEAN_SHARED: make_holder(3, 3, k, ST_UD);
      REQ_MAKE_UNIQUE, REQ_CLEAN_INVALID, REQ_MAKE_INVALID, REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL:
        make_holder(3, 3, k, ST_UD);
      default: ;
    endcase
    apb_write(REG_QUOTA_MAX + 4 * part, 1);
    env.sub.read_lat_min = 600;
    env.sub.read_lat_max = 600;
    env.rn[1].cmd_req(REQ_READ_NO_SNP, k + 1, cls, part);
    cycles(40);
    env.rn[r].cmd_req(op, k, cls, part, 6, 0, 0, 64'h00ff_00ff_00ff_00ff);
    wait_idle();
    `TB_ASSERT($sformatf("%s was retried", op.name()), env.sb.retries[cls] > retries)
    `TB_ASSERT($sformatf("%s was granted a credit", op.name()), env.sb.grants[cls] > grants)
    apb_write(REG_QUOTA_MAX + 4 * part, 84);
    env.sub.read_lat_min = 20;
    env.sub.read_lat_max = 80;
    flush_line(k);
    check_line(k, 17);
  endtask

  task malformed_forms(req_op_e op, longint unsigned k);
    pa_t base = line_pa(k);
    pa_t other_slice = base ^ (pa_t'(1) << SLICE_LSB);
    bit ptl = op inside {REQ_WRITE_NO_SNP_PTL, REQ_WRITE_UNIQUE_PTL};
    req_flit_t shapes[$];
    req_flit_t f;
    shapes.push_back(raw_req(op, 7, base));
    if (ptl) begin
      shapes.push_back(raw_req(op, 3, base | 4));
      shapes.push_back(raw_req(op, 1, base | 33));
    end else begin
      shapes.push_back(raw_req(op, 5, base));
      shapes.push_back(raw_req(op, 6, base | 8));
    end
    shapes.push_back(raw_req(op, 6, other_slice));
    shapes.push_back(raw_req(op, 6, base, 0));
    foreach (shapes[i]) env.rn[(i * 5) % NUM_RN].cmd_raw(shapes[i]);
    f = raw_req(op, 6, base);
    f.src_id = STRAY_NID;
    f.txn_id = 12'h321;
    env.mesh.send_req(f);
    cycles(100);
    wait_idle();
    check_log_counts();
    check_errors();
    clear_errors();
  endtask

  // ------------------------------------------------------------------
  // Two cores contend for a lock line with exclusive reads and exclusive CleanUniques. Each
  // core fails only after a monitor clear that follows its own read: the one write, or the
  // other core's success. So before anyone succeeds each core fails at most once, and each
  // core passes within three attempts. The test checks both bounds at every phase offset.
  localparam int EXCL_FIRST_LIMIT = 2;
  localparam int EXCL_EACH_LIMIT = 3;

  task excl_core(int r, longint unsigned k, int delay, output int attempts, output longint passed_at);
    int guard = 0;
    attempts = 0;
    passed_at = -1;
    cycles(delay);
    while (passed_at < 0 && attempts < 2 * EXCL_EACH_LIMIT && guard < 50) begin
      int st = env.rn[r].state(k_line(k));
      guard++;
      if (st inside {ST_SC, ST_UC, ST_UCE}) begin
        env.rn[r].cmd_simple(tb_rn::CMD_DROP, k);
        wait_rn(r);
      end
      env.rn[r].cmd_req(REQ_READ_SHARED, k, 0, 0, 6, 0, 1);
      wait_rn(r);
      st = env.rn[r].state(k_line(k));
      // With nobody else holding the line the read returns UC, and the store needs no home
      if (st == ST_UC) begin
        attempts++;
        passed_at = tb_ctx::cycle;
        env.rn[r].cmd_simple(tb_rn::CMD_STORE, k);
        wait_rn(r);
        break;
      end
      if (!(st inside {ST_SC, ST_SD})) continue;
      env.rn[r].cmd_req(REQ_CLEAN_UNIQUE, k, 0, 0, 6, 0, 1);
      wait_rn(r);
      attempts++;
      if (env.rn[r].last_excl == RESPERR_EXOK) begin
        passed_at = tb_ctx::cycle;
        `TB_ASSERT($sformatf("requester %0d holds the lock line unique after EXOK", r),
                   env.rn[r].state(k_line(k)) inside {ST_UC, ST_UD})
        env.rn[r].cmd_simple(tb_rn::CMD_STORE, k);
        wait_rn(r);
      end
    end
  endtask

  // Exclusive counters against the monitor outcomes of the reference model. Without errors they
  // also match the EXOK and OK responses that the requesters counted, but an exclusive that
  // passes and then meets an error counts as a pass while its Comp carries NDERR.
  task check_excl_counts();
    longint excl_pass = 0, excl_fail = 0;
    logic [31:0] pass_count, fail_count;
    for (int r = 0; r < NUM_RN; r++) begin
      excl_pass += env.rn[r].excl_pass;
      excl_fail += env.rn[r].excl_fail;
    end
    apb_read(REG_EXCL_PASS_COUNT, pass_count);
    apb_read(REG_EXCL_FAIL_COUNT, fail_count);
    $display("exclusive counters: %0d passed, %0d failed, requesters saw %0d EXOK and %0d OK",
             pass_count, fail_count, excl_pass, excl_fail);
    `TB_CHECK("EXCL_PASS_COUNT", cm_excl_count(0), longint'(pass_count))
    `TB_CHECK("EXCL_FAIL_COUNT", cm_excl_count(1), longint'(fail_count))
    if (cm_log_status() == 0) begin
      `TB_CHECK("exclusive stores answered EXOK", cm_excl_count(0), excl_pass)
      `TB_CHECK("exclusive stores answered OK", cm_excl_count(1), excl_fail)
    end
  endtask

  task t_excl_livelock();
    int offsets[7] = '{0, 3, 9, 17, 26, 41, 63};
    int write_delays[7] = '{0, 40, 15, 70, 5, 100, 30};
    longint unsigned k = 21000;
    int a = 3, b = 17, writer = 9, bystander = 25;
    require_built(REQ_CLEAN_UNIQUE);
    env.sub.read_lat_min = 60;
    env.sub.read_lat_max = 60;
    env.sub.write_lat_min = 30;
    env.sub.write_lat_max = 30;
    env.sub.dbid_lat_min = 4;
    env.sub.dbid_lat_max = 4;
    foreach (offsets[i]) begin
      int attempts[2];
      longint passed_at[2];
      int first_attempts;
      // A bystander keeps the line shared, so the first exclusive reads return SC
      env.rn[bystander].cmd_req(REQ_READ_SHARED, k);
      wait_idle();
      fork
        excl_core(a, k, 0, attempts[0], passed_at[0]);
        excl_core(b, k, offsets[i], attempts[1], passed_at[1]);
        begin
          cycles(write_delays[i]);
          if (req_supported(REQ_WRITE_UNIQUE_FULL) && i % 2 == 1) begin
            env.rn[writer].cmd_req(REQ_WRITE_UNIQUE_FULL, k);
          end else begin
            env.rn[writer].cmd_req(REQ_READ_UNIQUE, k);
            env.rn[writer].cmd_simple(tb_rn::CMD_STORE, k);
          end
          wait_rn(writer);
        end
      join
      `TB_ASSERT($sformatf("offset %0d: core %0d passed", offsets[i], a), passed_at[0] >= 0)
      `TB_ASSERT($sformatf("offset %0d: core %0d passed", offsets[i], b), passed_at[1] >= 0)
      first_attempts = passed_at[0] <= passed_at[1] ? attempts[0] : attempts[1];
      $display("excl_livelock: offset %0d, write at %0d: core %0d passed on attempt %0d, core %0d on attempt %0d",
               offsets[i], write_delays[i], a, attempts[0], b, attempts[1]);
      `TB_ASSERT($sformatf("offset %0d: first exclusive success within %0d attempts (took %0d)", offsets[i],
                           EXCL_FIRST_LIMIT, first_attempts), first_attempts <= EXCL_FIRST_LIMIT)
      `TB_ASSERT($sformatf("offset %0d: each core passes within %0d attempts (took %0d and %0d)", offsets[i],
                           EXCL_EACH_LIMIT, attempts[0], attempts[1]),
                 attempts[0] <= EXCL_EACH_LIMIT && attempts[1] <= EXCL_EACH_LIMIT)
      wait_idle();
      flush_line(k);
      check_line(k, 20);
      k++;
    end
    `TB_ASSERT("exclusive stores both passed and failed", env.rn[a].excl_pass + env.rn[b].excl_pass > 0
               && env.rn[a].excl_fail + env.rn[b].excl_fail > 0)
    check_excl_counts();
  endtask

  // ------------------------------------------------------------------
  // WriteUniquePtl merging with an owner's snooped UD or UDP line. A WriteUnique snoops only
  // once R's data is in, so the snooped data always comes second; we hold back R's data in one
  // run and the owner's answer in the other, and check that the snoop waited for the data.

  task t_wu_ptl_merge();
    logic [63:0] writes[3] = '{64'h0000_0000_0000_000f, 64'hff00_0000_ffff_0000, 64'h8421_8421_8421_8421};
    longint unsigned k = 22000;
    int n = 0;
    require_built(REQ_WRITE_UNIQUE_PTL);
    foreach (writes[w])
      for (int owner_state = 0; owner_state < 2; owner_state++)
        for (int order = 0; order < 2; order++) begin
          int owner = n % NUM_RN;
          int writer = (n + 5) % NUM_RN;
          make_holder(owner, owner, k, owner_state ? ST_UDP : ST_UD);
          // order 0: R's data held back, order 1: the owner's answer held back
          if (order == 0) env.rn[writer].wr_data_delay = 150;
          else env.rn[owner].snp_resp_delay = 150;
          env.sb.wdata_cycle = -1;
          env.sb.snp_data_cycle = -1;
          env.rn[writer].cmd_req(REQ_WRITE_UNIQUE_PTL, k, n % NUM_CLASS, n % NUM_PART, 6, 0, 0, writes[w]);
          wait_idle();
          `TB_ASSERT($sformatf("write data reached the home before the snooped data (cycles %0d and %0d)",
                               env.sb.wdata_cycle, env.sb.snp_data_cycle),
                     env.sb.wdata_cycle >= 0 && env.sb.snp_data_cycle > env.sb.wdata_cycle)
          env.rn[writer].wr_data_delay = 0;
          env.rn[owner].snp_resp_delay = 0;
          expect_state(owner, k, ST_I);
          check_line(k, n + 11);
          k++;
          n++;
        end
  endtask

  // ------------------------------------------------------------------
  // Lines base + j * SF_SETS fall in one filter set. Line 0 gets a single holder, the other 15
  // two sharers each, so that line 0 has the fewest sharers and is the next victim of the set.
  task fill_set(longint unsigned base, int lone, bit lone_shared);
    for (int j = 1; j < SF_WAYS; j++) env.rn[24 + j % 4].cmd_req(REQ_READ_SHARED, base + j * SF_SETS);
    wait_idle();
    for (int j = 1; j < SF_WAYS; j++) env.rn[28 + j % 4].cmd_req(REQ_READ_SHARED, base + j * SF_SETS);
    env.rn[lone].cmd_req(REQ_READ_SHARED, base);
    wait_idle();
    if (lone_shared) begin
      env.rn[23].cmd_req(REQ_READ_SHARED, base);
      wait_idle();
      env.rn[23].cmd_req(REQ_EVICT, base);
      wait_idle();
      expect_state(lone, base, ST_SC);
    end
  endtask

  // Every copy of the set's lines goes, so the next iteration starts from an empty set
  task empty_set(longint unsigned base, int lines);
    for (int j = 0; j < lines; j++) flush_line(base + j * SF_SETS);
  endtask

  task t_clean_unique_after_back_invalidation();
    int delays[10] = '{0, 2, 4, 6, 8, 10, 12, 14, 18, 24};
    longint unsigned base = 23000;
    require_built(REQ_CLEAN_UNIQUE);
    foreach (delays[i]) begin
      int st;
      fill_set(base, 0, 1);
      // Another requester's miss evicts R0's lone SC copy while R0 upgrades it
      env.rn[20].cmd_req(REQ_READ_SHARED, base + SF_WAYS * SF_SETS);
      cycles(delays[i]);
      if (env.rn[0].state(k_line(base)) == ST_SC) env.rn[0].cmd_req(REQ_CLEAN_UNIQUE, base);
      wait_idle();
      st = env.rn[0].state(k_line(base));
      $display("clean_unique_after_back_invalidation: CleanUnique %0d cycles after the miss, requester 0 ends in %s",
               delays[i], state_name(st));
      if (st inside {ST_UC, ST_UCE}) begin
        env.rn[0].cmd_simple(tb_rn::CMD_STORE, base, 64'h0000_0000_ffff_0000);
        wait_idle();
      end
      empty_set(base, SF_WAYS + 1);
      check_line(base, 5);
      base++;
    end
    $display("clean_unique_after_back_invalidation: %0d runs got Comp_UC after losing the copy",
             env.rn[0].cu_from_i);
    `TB_ASSERT("a CleanUnique completed after its copy was back-invalidated", env.rn[0].cu_from_i > 0)
  endtask

  // A read waits in the hazard chain behind a slow head while a miss in the set evicts its line
  task t_binv_race_chained_read();
    int delays[6] = '{0, 20, 120, 250, 300, 330};
    longint unsigned base = 24000;
    int hits = 0;
    env.mesh.fwd_resp_delay = 300;
    foreach (delays[i]) begin
      line_t victim = k_line(base);
      longint snoops_before;
      bit raced = 0;
      fill_set(base, 0, 0);
      snoops_before = env.sb.binv_snoops.exists(victim) ? env.sb.binv_snoops[victim] : 0;
      // Head: a DCT read whose forwarder answers late. Behind it: a read that waits in the chain.
      env.rn[1].cmd_req(REQ_READ_ONCE, base);
      env.rn[2].cmd_simple(tb_rn::CMD_DELAY, base, '1, 4);
      env.rn[2].cmd_req(REQ_READ_SHARED, base);
      env.rn[20].cmd_simple(tb_rn::CMD_DELAY, base, '1, 8 + delays[i]);
      env.rn[20].cmd_req(REQ_READ_SHARED, base + SF_WAYS * SF_SETS);
      cycles(2);
      while (!env.idle() || cm_quiet() != 0) begin
        @(negedge vif.clk);
        if (env.rn[2].busy.exists(victim) && env.sb.binv_snoops.exists(victim) && env.sb.binv_snoops[victim] > snoops_before)
          raced = 1;
        if (tb_ctx::cycle - env.last_progress > 5000) tb_ctx::fail("binv_race_chained_read: no progress");
      end
      wait_idle();
      $display("binv_race_chained_read: miss %0d cycles after the head: the back-invalidation %s",
               delays[i], raced ? "ran while the read waited in the chain" : "ran after the read completed");
      if (raced) hits++;
      empty_set(base, SF_WAYS + 1);
      base++;
    end
    env.mesh.fwd_resp_delay = 0;
    `TB_ASSERT("a back-invalidation of the line ran while a read waited in its chain", hits > 0)
  endtask

  // ------------------------------------------------------------------
  // An earlier read's forwarding snoop reaches an owner whose copyback of the line is outstanding

  task t_writeback_crossing_forwarding_snoop();
    req_op_e reads[4] = '{REQ_READ_SHARED, REQ_READ_CLEAN, REQ_READ_NOT_SHARED_DIRTY, REQ_READ_ONCE};
    req_op_e copybacks[2] = '{REQ_WRITE_BACK_FULL, REQ_WRITE_CLEAN_FULL};
    int owners[2] = '{ST_UD, ST_SD};
    longint unsigned k = 25000;
    int n = 0;
    longint crossed = 0;
    foreach (owners[o])
      foreach (copybacks[c])
        foreach (reads[q])
          for (int delay = 1; delay <= 3; delay += 2) begin
            int owner = n % NUM_RN;
            int reader = (n + 9) % NUM_RN;
            longint lost = env.rn[owner].copyback_crossed;
            make_holder(owner, (n + 17) % NUM_RN, k, owners[o]);
            env.rn[reader].cmd_req(reads[q], k);
            env.rn[owner].cmd_simple(tb_rn::CMD_DELAY, k, '1, delay);
            env.rn[owner].cmd_req(copybacks[c], k);
            wait_idle();
            if (env.rn[owner].copyback_crossed > lost) crossed++;
            else tb_ctx::fail($sformatf("%s from %s and %s: the snoop did not cross the copyback", reads[q].name(),
                                        state_name(owners[o]), copybacks[c].name()));
            // Memory must hold the dirty line now
            env.rn[(n + 3) % NUM_RN].cmd_req(REQ_READ_NO_SNP, k);
            wait_idle();
            flush_line(k);
            k++;
            n++;
          end
    $display("writeback_crossing_forwarding_snoop: %0d crossings", crossed);
  endtask

  // ------------------------------------------------------------------
  // A snoop of a new flow crossing the snooped core's own copyback or Evict, both orders

  task snoop_cross(req_op_e op, ref int n, ref longint unsigned k);
    req_op_e copybacks[4] = '{REQ_WRITE_BACK_FULL, REQ_WRITE_BACK_PTL, REQ_WRITE_CLEAN_FULL, REQ_EVICT};
    require_built(op);
    foreach (copybacks[c])
      for (int order = 0; order < 3; order++) begin
        int holder = n % NUM_RN;
        int r = (n + 9) % NUM_RN;
        int helper = (n + 17) % NUM_RN;
        int st;
        req_op_e cb = copybacks[c];
        // CleanUnique needs R to share the line, so the holder is SD or SC
        if (op == REQ_CLEAN_UNIQUE) begin
          if (cb == REQ_WRITE_BACK_PTL) continue;
          st = cb == REQ_EVICT ? ST_SC : ST_SD;
          if (st == ST_SD) make_holder(holder, r, k, ST_SD);
          else begin
            env.rn[holder].cmd_req(REQ_READ_SHARED, k);
            wait_idle();
            env.rn[r].cmd_req(REQ_READ_SHARED, k);
            wait_idle();
          end
        end else begin
          st = cb == REQ_WRITE_BACK_PTL ? ST_UDP : cb == REQ_EVICT ? ST_UC : ST_UD;
          make_holder(holder, helper, k, st);
          if (op == REQ_MAKE_UNIQUE && n % 2 == 1) begin
            // MakeUnique from SC beside an SD owner, when the copyback allows it
            if (st == ST_UD) begin
              env.rn[r].cmd_req(REQ_READ_SHARED, k);
              wait_idle();
            end
          end
        end
        // order 0: copyback first, then 1 and 3 cycles after the request
        if (order == 0) begin
          env.rn[holder].cmd_req(cb, k);
          env.rn[r].cmd_simple(tb_rn::CMD_DELAY, k, '1, 1);
          env.rn[r].cmd_req(op, k, n % NUM_CLASS, n % NUM_PART, 6, 0, 0, 64'h0000_ffff_0000_00ff);
        end else begin
          env.rn[r].cmd_req(op, k, n % NUM_CLASS, n % NUM_PART, 6, 0, 0, 64'h0000_ffff_0000_00ff);
          env.rn[holder].cmd_simple(tb_rn::CMD_DELAY, k, '1, 2 * order - 1);
          env.rn[holder].cmd_req(cb, k);
        end
        wait_idle();
        flush_line(k);
        check_line(k, n + 3);
        k++;
        n++;
      end
  endtask

  task t_snoop_cross(int which);
    longint unsigned k = 26000 + 1000 * which;
    int n = 0;
    case (which)
      0: begin
        snoop_cross(REQ_CLEAN_INVALID, n, k);
        snoop_cross(REQ_CLEAN_UNIQUE, n, k);
      end
      1: begin
        snoop_cross(REQ_MAKE_INVALID, n, k);
        snoop_cross(REQ_MAKE_UNIQUE, n, k);
        snoop_cross(REQ_WRITE_UNIQUE_FULL, n, k);
      end
      2: snoop_cross(REQ_WRITE_UNIQUE_PTL, n, k);
      default: snoop_cross(REQ_CLEAN_SHARED, n, k);
    endcase
  endtask

  // ------------------------------------------------------------------
  // Every built class in the random mix, exclusives and the no-snoop lines included

  function void mix_all_classes();
    for (int r = 0; r < NUM_RN; r++) begin
      tb_traffic t = env.rn[r].tr;
      t.w_clean_unique = 2;
      t.w_clean_unique_excl = 2;
      t.w_make_unique = 1;
      t.w_clean_shared = 1;
      t.w_clean_invalid = 1;
      t.w_make_invalid = 1;
      t.w_write_unique = 1;
      t.w_excl_read = 2;
      t.excl_percent = 30;
      t.excl_store_percent = 60;
      t.own_line_percent = 30;
      t.w_no_snp_pool = 6;
      t.atomic_percent = 4;
    end
  endfunction

  task print_mix();
    longint issued[req_op_e];
    longint excl_pass = 0, excl_fail = 0;
    string line = "";
    for (int r = 0; r < NUM_RN; r++) begin
      foreach (env.rn[r].issued[op]) begin
        if (!issued.exists(op)) issued[op] = 0;
        issued[op] += env.rn[r].issued[op];
      end
      excl_pass += env.rn[r].excl_pass;
      excl_fail += env.rn[r].excl_fail;
    end
    foreach (issued[op]) line = {line, $sformatf(" %s %0d", op.name(), issued[op])};
    $display("random: requests issued:%s", line);
    $display("random: exclusive stores %0d passed, %0d failed", excl_pass, excl_fail);
    check_excl_counts();
  endtask

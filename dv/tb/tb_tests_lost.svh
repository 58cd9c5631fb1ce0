// Dirty data lost to a snoop error, and the follow-up that takes away the copies made from it

  // One case: the request under test, then every copy's state, the error log and the line
  // read back by two other requesters against the model
  task lost_case(string what, req_op_e op, longint unsigned k, int r, int q, int other, int after_q,
                 int after_r, bit excl = 0);
    longint followups = cm_followups();
    env.rn[r].cmd_req(op, k, 0, 0, 6, 0, excl);
    wait_idle();
    `TB_CHECK({what, ": follow-up rounds"}, followups + 1, cm_followups())
    `TB_CHECK({what, ": armed snoop error used"}, 0, env.rn[q].snoop_err_beats.size())
    `TB_CHECK({what, ": second armed snoop error used"}, 0, env.rn[q].second_snoop_err_beats.size())
    `TB_CHECK({what, ": armed forward of dirty data used"}, 0, env.rn[q].fwd_pass_dirty.size())
    `TB_CHECK({what, ": armed store after the answer used"}, 0, env.rn[q].store_after_snoop.size())
    expect_state(q, k, after_q);
    expect_state(r, k, after_r);
    if (other >= 0) expect_state(other, k, ST_I);
    check_one_error();
    flush_line(k);
    check_line(k, (r + 3) % NUM_RN);
  endtask

  task t_lost_dirty_line();
    logic [1:0] beats[3] = '{2'b01, 2'b10, 2'b11};
    req_op_e reads[2] = '{REQ_READ_SHARED, REQ_READ_CLEAN};
    longint unsigned k = 97000;
    int q = 7, r = 20, sharer = 11;

    // CleanShared to a UD owner that passes its line with an error and keeps UC
    foreach (beats[b]) begin
      make_holder(q, q, k, ST_UD);
      env.rn[q].snoop_err_beats[k_line(k)] = beats[b];
      lost_case($sformatf("CleanShared, UD owner, bad beats %b", beats[b]), REQ_CLEAN_SHARED, k, r, q, -1,
                ST_I, ST_I);
      k++;
    end

    // CleanShared from an SC sharer beside the SD owner: every recorded holder, R included
    make_holder(q, r, k, ST_SD);
    env.rn[sharer].cmd_req(REQ_READ_SHARED, k);
    wait_idle();
    env.rn[q].snoop_err_beats[k_line(k)] = 2'b10;
    lost_case("CleanShared from SC beside an SD owner and a second sharer", REQ_CLEAN_SHARED, k, r, q, sharer,
              ST_I, ST_I);
    k++;

    // CleanUnique from SC beside an SD owner whose dirty data carries an error
    foreach (beats[b]) begin
      make_holder(q, r, k, ST_SD);
      expect_state(r, k, ST_SC);
      env.rn[q].snoop_err_beats[k_line(k)] = beats[b];
      lost_case($sformatf("CleanUnique from SC beside an SD owner, bad beats %b", beats[b]), REQ_CLEAN_UNIQUE, k,
                r, q, -1, ST_I, ST_UCE);
      k++;
    end

    // Also with a second SC sharer, which the first round already invalidates
    make_holder(q, r, k, ST_SD);
    env.rn[sharer].cmd_req(REQ_READ_SHARED, k);
    wait_idle();
    env.rn[q].snoop_err_beats[k_line(k)] = 2'b01;
    lost_case("CleanUnique from SC beside an SD owner and a second sharer", REQ_CLEAN_UNIQUE, k, r, q, sharer,
              ST_I, ST_UCE);
    k++;

    // An exclusive CleanUnique, with the monitor set by an exclusive read served by DCT
    make_holder(q, q, k, ST_UD);
    env.rn[r].cmd_req(REQ_READ_SHARED, k, 0, 0, 6, 0, 1);
    wait_idle();
    expect_state(r, k, ST_SC);
    env.rn[q].snoop_err_beats[k_line(k)] = 2'b10;
    lost_case("exclusive CleanUnique from SC beside an SD owner", REQ_CLEAN_UNIQUE, k, r, q, -1, ST_I, ST_UCE, 1);
    k++;

    // A read served by DCT from a dirty owner that also passes its line with an error. The
    // follow-up goes to the owner, now SC, and to R, which the forwarder sent SC.
    foreach (reads[i])
      foreach (beats[b]) begin
        make_holder(q, q, k, ST_UD);
        env.rn[q].fwd_pass_dirty[k_line(k)] = 1;
        env.rn[q].snoop_err_beats[k_line(k)] = beats[b];
        lost_case($sformatf("%s forwarded by a UD owner, bad beats %b", reads[i].name(), beats[b]), reads[i], k,
                  r, q, -1, ST_I, ST_I);
        k++;
      end

    // The same from an SD owner beside an SC sharer, which the follow-up also reaches
    make_holder(q, sharer, k, ST_SD);
    env.rn[q].fwd_pass_dirty[k_line(k)] = 1;
    env.rn[q].snoop_err_beats[k_line(k)] = 2'b10;
    lost_case("ReadShared forwarded by an SD owner beside a sharer", REQ_READ_SHARED, k, r, q, sharer, ST_I, ST_I);
    k++;

    // The UC copy left by CleanShared is written before the follow-up reaches it, so the
    // follow-up returns that line and memory takes it
    foreach (beats[b]) begin
      make_holder(q, q, k, ST_UD);
      env.rn[q].snoop_err_beats[k_line(k)] = beats[b];
      env.rn[q].store_after_snoop[k_line(k)] = 1;
      lost_case($sformatf("CleanShared, UD owner stores before the follow-up, bad beats %b", beats[b]),
                REQ_CLEAN_SHARED, k, r, q, -1, ST_I, ST_I);
      k++;
    end

    // The follow-up answer carries an error as well: the stored line is lost too, memory keeps
    // its value from before the CleanShared, and the second error is logged
    make_holder(q, q, k, ST_UD);
    env.rn[q].snoop_err_beats[k_line(k)] = 2'b01;
    env.rn[q].second_snoop_err_beats[k_line(k)] = 2'b10;
    env.rn[q].store_after_snoop[k_line(k)] = 1;
    lost_case("CleanShared, UD owner stores before a follow-up answered with an error", REQ_CLEAN_SHARED, k, r, q,
              -1, ST_I, ST_I);
    k++;
  endtask

  // ------------------------------------------------------------------
  // A pulled StashOnceShared runs as a ReadShared by T, so after a lost dirty line the follow-up
  // goes to the holders the filter would record other than T, and to T, which the forwarder
  // sent SC. R is one of those holders in the last case.

  task stash_lost_case(string what, longint unsigned k, int r, int t, int q, int sharer);
    longint followups = cm_followups();
    longint pulled = env.rn[t].stash_pulled;
    env.rn[t].stash_decline_percent = 0;
    env.rn[r].cmd_stash(REQ_STASH_ONCE_SHARED, k, 1, rn_nid(t));
    wait_idle();
    `TB_CHECK({what, ": target pulled"}, pulled + 1, env.rn[t].stash_pulled)
    `TB_CHECK({what, ": follow-up rounds"}, followups + 1, cm_followups())
    `TB_CHECK({what, ": armed snoop error used"}, 0, env.rn[q].snoop_err_beats.size())
    `TB_CHECK({what, ": armed forward of dirty data used"}, 0, env.rn[q].fwd_pass_dirty.size())
    expect_state(q, k, ST_I);
    expect_state(t, k, ST_I);
    expect_state(r, k, ST_I);
    if (sharer >= 0) expect_state(sharer, k, ST_I);
    `TB_CHECK({what, ": error status"}, 1 << ERR_SNOOP, cm_log_status())
    check_one_error();
    flush_line(k);
    check_line(k, (t + 3) % NUM_RN);
  endtask

  task t_lost_dirty_stash();
    logic [1:0] beats[3] = '{2'b01, 2'b10, 2'b11};
    longint unsigned k = 97500;
    int q = 7, r = 20, t = 26, sharer = 11;
    require_stash();

    foreach (beats[b]) begin
      make_holder(q, q, k, ST_UD);
      env.rn[q].fwd_pass_dirty[k_line(k)] = 1;
      env.rn[q].snoop_err_beats[k_line(k)] = beats[b];
      stash_lost_case($sformatf("StashOnceShared forwarded by a UD owner, bad beats %b", beats[b]), k, r, t, q, -1);
      k++;
    end

    make_holder(q, sharer, k, ST_SD);
    env.rn[q].fwd_pass_dirty[k_line(k)] = 1;
    env.rn[q].snoop_err_beats[k_line(k)] = 2'b10;
    stash_lost_case("StashOnceShared forwarded by an SD owner beside a sharer", k, r, t, q, sharer);
    k++;

    make_holder(q, r, k, ST_SD);
    env.rn[q].fwd_pass_dirty[k_line(k)] = 1;
    env.rn[q].snoop_err_beats[k_line(k)] = 2'b01;
    stash_lost_case("StashOnceShared from the SC sharer beside an SD owner", k, r, t, q, -1);
    k++;
  endtask

  // ------------------------------------------------------------------
  // The UD owner keeps UC after its SnpCleanShared answer, stores, and sends a copyback, which
  // waits in the chain behind the CleanShared. The follow-up reaches the owner first, so the
  // owner answers with its stored line, memory takes it, and the copyback carries Resp I.
  // The owner's first answer is held back so that the copyback reaches the home in time.

  task copyback_cross_case(string what, req_op_e copyback, longint unsigned k, int r, int q, logic [1:0] beats,
                           bit write_error);
    longint followups = cm_followups();
    longint crossed = env.rn[q].copyback_crossed;
    longint start;
    line_t line = k_line(k);
    make_holder(q, q, k, ST_UD);
    env.rn[q].snoop_err_beats[line] = beats;
    env.rn[q].store_after_snoop[line] = 1;
    env.rn[q].snp_resp_delay = 60;
    if (write_error) arm_write_error(k);
    env.rn[r].cmd_req(REQ_CLEAN_SHARED, k);
    start = tb_ctx::cycle;
    while (env.rn[q].held.size() == 0) begin
      @(negedge vif.clk);
      if (tb_ctx::cycle - start > 5000) tb_ctx::fail({what, ": the owner was never snooped"});
    end
    `TB_CHECK({what, ": owner stored after its answer"}, ST_UD, env.rn[q].state(line))
    env.rn[q].cmd_req(copyback, k);
    wait_idle();
    env.rn[q].snp_resp_delay = 0;

    `TB_CHECK({what, ": follow-up rounds"}, followups + 1, cm_followups())
    `TB_CHECK({what, ": follow-up met the outstanding copyback"}, crossed + 1, env.rn[q].copyback_crossed)
    `TB_CHECK({what, ": armed snoop error used"}, 0, env.rn[q].snoop_err_beats.size())
    `TB_CHECK({what, ": armed store after the answer used"}, 0, env.rn[q].store_after_snoop.size())
    `TB_CHECK({what, ": memory write errors left armed"}, 0, write_errors_armed())
    expect_state(q, k, ST_I);
    expect_state(r, k, ST_I);
    `TB_CHECK({what, ": error status"}, (1 << ERR_SNOOP) | (write_error ? 1 << ERR_MEM_WRITE : 0), cm_log_status())
    check_one_error();
    check_line(k, (r + 3) % NUM_RN);
  endtask

  task t_lost_dirty_copyback_cross();
    longint unsigned k = 97600;
    copyback_cross_case("WriteBackFull crossing the follow-up, bad beat 0", REQ_WRITE_BACK_FULL, k, 20, 7, 2'b01, 0);
    copyback_cross_case("WriteBackFull crossing the follow-up, bad beat 1", REQ_WRITE_BACK_FULL, k + 1, 4, 29, 2'b10, 0);
    copyback_cross_case("WriteCleanFull crossing the follow-up, both beats bad", REQ_WRITE_CLEAN_FULL, k + 2, 13, 2,
                        2'b11, 0);
  endtask

  // ------------------------------------------------------------------
  // The follow-up returns a stored line without an error, and the memory write of that line
  // fails. The error is logged after the snoop error, and R's Comp carries NDERR as before.

  task t_lost_dirty_write_error();
    logic [1:0] beats[2] = '{2'b01, 2'b10};
    longint unsigned k = 97700;
    int q = 9, r = 22;
    foreach (beats[b]) begin
      string what = $sformatf("CleanShared, UD owner stores before the follow-up, bad beats %b, memory write error",
                              beats[b]);
      longint followups = cm_followups();
      make_holder(q, q, k, ST_UD);
      env.rn[q].snoop_err_beats[k_line(k)] = beats[b];
      env.rn[q].store_after_snoop[k_line(k)] = 1;
      arm_write_error(k);
      env.rn[r].cmd_req(REQ_CLEAN_SHARED, k);
      wait_idle();
      `TB_CHECK({what, ": follow-up rounds"}, followups + 1, cm_followups())
      `TB_CHECK({what, ": memory write errors left armed"}, 0, write_errors_armed())
      `TB_CHECK({what, ": error status"}, (1 << ERR_SNOOP) | (1 << ERR_MEM_WRITE), cm_log_status())
      expect_state(q, k, ST_I);
      expect_state(r, k, ST_I);
      check_one_error();
      check_line(k, (r + 3) % NUM_RN);
      k++;
    end

    // The same with the write error on the follow-up of a crossing copyback
    copyback_cross_case("WriteBackFull crossing the follow-up, memory write error", REQ_WRITE_BACK_FULL, k, 17, 5,
                        2'b10, 1);
  endtask

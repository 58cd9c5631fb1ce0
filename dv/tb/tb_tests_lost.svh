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

// Tests of memory data beats that a home read must not count

  // ------------------------------------------------------------------
  // A repeated beat 0, a repeated beat 1, and beats with DataID 2 and 3 reach the home between
  // the two real beats of a home read. Each is dropped and logged by the data buffer, and the
  // read waits for its real beat, which the subordinate holds back.

  task t_mem_data_bogus_beat();
    string names[4] = '{"repeated DataID 0", "repeated DataID 1", "DataID 2", "DataID 3"};
    logic firsts[4] = '{1'b0, 1'b1, 1'b0, 1'b1};
    dataid_t bogus_ids[4] = '{2'd0, 2'd1, 2'd2, 2'd3};
    longint unsigned k = 93000;
    int n = 0;
    if (env.axi_build)
      tb_ctx::fail("mem_data_bogus_beat runs in MESH only, because memory data never comes on the fabric in AXI");
    atomics_on();
    mem_latency(60, 120);
    foreach (names[b])
      for (int flow = 0; flow < 3; flow++) begin
        int r = (n + 2) % NUM_RN;
        int holder = (n + 14) % NUM_RN;
        longint sent = env.sub.bogus_beats;
        longint dropped = cm_unexpected_dat();
        tb_sub::bogus_beat_t bogus;
        string what;
        case (flow)
          0: what = "atomic home read";
          1: what = "ReadShared merged with a UDP holder";
          default: what = "ReadUnique merged with a UDP holder";
        endcase
        what = $sformatf("%s, %s", what, names[b]);

        // Odd cases mark the bogus beat bad, which must not reach the read either
        bogus.first = firsts[b];
        bogus.data_id = bogus_ids[b];
        bogus.resp_err = n % 2 ? RESPERR_DERR : RESPERR_OK;
        if (flow != 0) make_holder(holder, holder, k, ST_UDP);
        env.sub.bogus_beat[k_line(k)] = bogus;
        case (flow)
          0: atomic_random(r, REQ_ATOMIC_LOAD_ADD, k, 3, 40);
          1: env.rn[r].cmd_req(REQ_READ_SHARED, k);
          default: env.rn[r].cmd_req(REQ_READ_UNIQUE, k);
        endcase
        wait_idle();

        `TB_CHECK({what, ": bogus beat sent"}, sent + 1, env.sub.bogus_beats)
        `TB_CHECK({what, ": bogus beats the model dropped"}, dropped + 1, cm_unexpected_dat())
        `TB_CHECK({what, ": error status"}, unexpected_dat_status(), cm_log_status())
        check_one_error();
        flush_line(k);
        check_line(k, n + 5);
        k++;
        n++;
      end
  endtask

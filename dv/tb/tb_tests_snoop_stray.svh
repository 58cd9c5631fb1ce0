// Stray snoop data beats at the top level

  // ------------------------------------------------------------------
  // A snoop job waits for the owner's data while a stray beat reaches the home on the same
  // ID: DataID 0 from a requester that was not snooped, ahead of the answer or between its
  // beats, or DataID 0 a second time from the owner. The stray carries the inverted line, so a
  // merge would show in R's data or in memory. It must be dropped and logged by the snoop
  // engine, and the line must hold the owner's data.

  task t_snoop_stray_beat();
    int kinds[3] = '{tb_rn::STRAY_SNP_OTHER_NODE, tb_rn::STRAY_SNP_OTHER_NODE, tb_rn::STRAY_SNP_REPEAT};
    int slots[3] = '{0, 1, 1};
    string kind_names[3] = '{"a beat from a requester not snooped, ahead of the answer",
                             "a beat from a requester not snooped, between the answer's beats",
                             "a second DataID 0 from the owner"};
    longint unsigned k = 99500;
    int n = 0;
    mem_latency(20, 60);
    foreach (kinds[s])
      for (int flow = 0; flow < 3; flow++) begin
        int r = n % NUM_RN;
        int q = (n + 11) % NUM_RN;
        int other = (n + 23) % NUM_RN;
        longint dropped = cm_unexpected_dat();
        longint strays = env.rn[q].snoop_strays;
        logic [31:0] info;
        string what;

        // Owner, then the request that snoops it
        make_holder(q, q, k, flow == 1 ? ST_UDP : ST_UD);
        env.rn[q].snoop_stray[k_line(k)] = kinds[s];
        env.rn[q].snoop_stray_slot = slots[s];
        env.rn[q].snoop_stray_src = rn_nid(other);
        env.rn[q].snoop_stray_err = n % 2 ? RESPERR_DERR : RESPERR_OK;
        case (flow)
          0: begin
            what = "ReadUnique snooping a UD owner";
            env.rn[r].cmd_req(REQ_READ_UNIQUE, k, n % NUM_CLASS, n % NUM_PART);
          end
          1: begin
            what = "ReadShared snooping a UDP owner";
            env.rn[r].cmd_req(REQ_READ_SHARED, k, n % NUM_CLASS, n % NUM_PART);
          end
          default: begin
            what = "CleanShared snooping a UD owner";
            env.rn[r].cmd_req(REQ_CLEAN_SHARED, k, n % NUM_CLASS, n % NUM_PART);
          end
        endcase
        what = $sformatf("%s, %s%s", what, kind_names[s], n % 2 ? " with DERR" : "");
        wait_idle();

        `TB_CHECK({what, ": stray beats sent"}, strays + 1, env.rn[q].snoop_strays)
        `TB_CHECK({what, ": stray beats the model dropped"}, dropped + 1, cm_unexpected_dat())
        `TB_CHECK({what, ": error status"}, unexpected_dat_status(), cm_log_status())
        expect_state(other, k, ST_I);
        case (flow)
          0: begin
            expect_state(r, k, ST_UD);
            expect_state(q, k, ST_I);
          end
          1: expect_state(q, k, ST_I);
          default: begin
            expect_state(r, k, ST_I);
            expect_state(q, k, ST_UC);
          end
        endcase

        // The log names the snoop engine and the stray's source, as the model does
        apb_read(REG_ERR_LOG_INFO, info);
        `TB_CHECK({what, ": ERR_LOG_INFO UNIT"}, ERR_SRC_SNOOP, info[6:4])
        `TB_CHECK({what, ": ERR_LOG_INFO SRC_ID"}, kinds[s] == tb_rn::STRAY_SNP_REPEAT ? rn_nid(q) : rn_nid(other),
                  info[15:8])
        check_one_error();

        // Memory holds the owner's data once every copy is flushed
        flush_line(k);
        check_line(k, n + 5);
        k++;
        n++;
      end
    $display("%s: %0d stray snoop beats dropped", tb_ctx::test, cm_unexpected_dat());
  endtask

// Messages the home must drop and log, atomic operands with clear BE, and Evict by an O owner

  // ------------------------------------------------------------------
  // Response opcodes that no unit takes, then Comp and DBIDResp, one at a time on an idle home,
  // each from a requester node on the TxnID of a request home ID. Each is dropped and logged
  // once, by the memory port for Comp and DBIDResp in MESH, which takes them from any node, and
  // by the tracker otherwise. The log is cleared before the next. Traffic afterwards runs on the
  // IDs they named.

  task t_unexpected_rsp_opcode();
    rsp_op_e opcodes[$] = '{RSP_READ_RECEIPT, RSP_RETRY_ACK, RSP_COMP_DBID_RESP, RSP_PCRD_GRANT, rsp_op_e'(5'h00),
                            rsp_op_e'(5'h0a), rsp_op_e'(5'h10), rsp_op_e'(5'h1f)};
    int txns[5] = '{12'h012, 0, 40, 87, 5};

    // Nothing comes from a subordinate in AXI, so these two have no taker there
    opcodes.push_back(RSP_COMP);
    opcodes.push_back(RSP_DBID_RESP);

    foreach (opcodes[i]) begin
      int r = (3 + 7 * i) % NUM_RN;
      int txn = txns[i % 5];
      int unit = (!env.axi_build && opcodes[i] inside {RSP_COMP, RSP_DBID_RESP}) ? ERR_SRC_MEMPORT : ERR_SRC_TRACKER;
      rsp_flit_t f = '0;
      logic [31:0] status;
      string what = $sformatf("RXRSP opcode 0x%02h from node 0x%02h on TxnID 0x%03h", opcodes[i], rn_nid(r), txn);
      f.qos = qos_t'(i);
      f.tgt_id = HOME_NID;
      f.src_id = rn_nid(r);
      f.txn_id = txn_t'(txn);
      f.opcode = opcodes[i];
      f.resp = RESP_SC;
      f.dbid = txn_t'(i + 1);
      f.pcrd_type = class_t'(i);
      f.part_id = part_t'(i);
      env.mesh.send_rsp(f);
      cycles(40);
      wait_idle();

      apb_read(REG_ERR_STATUS, status);
      `TB_CHECK({what, ": ERR_STATUS"}, 1 << ERR_UNEXPECTED_RSP, status)
      `TB_CHECK({what, ": o_irq"}, 1, vif.irq)
      expect_log(what, ERR_UNEXPECTED_RSP, unit, rn_nid(r), '0, txn);
    end

    traffic_random(512, 24);
    wait_idle();
    env.traffic(0);
    `TB_ASSERT("traffic completed after the dropped responses", total_done() > 0)
  endtask

  // ------------------------------------------------------------------
  // A WriteDataCancel on the DBID of a live write, ahead of its first beat or between its
  // beats, with the real beats 12 cycles later. The cancel is dropped and logged once by the
  // tracker, and memory takes the real bytes.

  task t_write_data_cancel();
    req_op_e ops[4] = '{REQ_WRITE_NO_SNP_FULL, REQ_WRITE_UNIQUE_PTL, REQ_WRITE_BACK_FULL, REQ_ATOMIC_LOAD_ADD};
    longint unsigned k = 100000;
    int n = 0;
    atomics_on();
    mem_latency(20, 60);
    foreach (ops[i])
      for (int slot = 0; slot < 2; slot++) begin
        int r = (5 + 9 * n) % NUM_RN;
        longint dropped = cm_unexpected_dat();
        string what = $sformatf("%s with a WriteDataCancel %s", ops[i].name(),
                                slot ? "between its beats" : "ahead of its data");
        if (ops[i] == REQ_WRITE_BACK_FULL) make_holder(r, r, k, ST_UD);
        env.rn[r].wr_cancel_slot = slot;
        case (ops[i])
          REQ_WRITE_UNIQUE_PTL: env.rn[r].cmd_req(ops[i], k, n % NUM_CLASS, n % NUM_PART, 6, 0, 0,
                                                  64'h0ff0_00ff_ff00_f00f);
          REQ_ATOMIC_LOAD_ADD: atomic_random(r, ops[i], k, 3, slot ? 40 : 8, n % NUM_CLASS, n % NUM_PART);
          default: env.rn[r].cmd_req(ops[i], k, n % NUM_CLASS, n % NUM_PART);
        endcase
        wait_idle();

        `TB_CHECK({what, ": cancel sent"}, -1, env.rn[r].wr_cancel_slot)
        `TB_CHECK({what, ": beats the model dropped"}, dropped + 1, cm_unexpected_dat())
        expect_state(r, k, ST_I);
        expect_log(what, ERR_UNEXPECTED_DAT, ERR_SRC_TRACKER, rn_nid(r), '0, env.rn[r].last_dbid);
        check_line(k, n + 3);
        k++;
        n++;
      end
  endtask

  // ------------------------------------------------------------------
  // On an idle home each new request takes the lowest free ID, so two atomics in turn share one
  // ID and its operand store row. The second carries its operand beat with every BE clear, so
  // its operand is zero, whatever the row held from the first.

  typedef struct {
    req_op_e op;
    int size;
    int offset;
    logic [255:0] value;
  } atomic_step_t;

  task atomic_pair(atomic_step_t first, atomic_step_t second, bit same_line, longint unsigned k, int n,
                   output logic [127:0] old);
    int a = (2 + 5 * n) % NUM_RN;
    int b = (19 + 3 * n) % NUM_RN;
    longint unsigned k_second = same_line ? k : k + 1;
    string what = $sformatf("%s after %s on the same ID", second.op.name(), first.op.name());
    txn_t first_id;
    atomic(a, first.op, k, first.size, first.offset, first.value);
    wait_idle();
    first_id = env.rn[a].last_dbid;
    atomic(b, second.op, k_second, second.size, second.offset, second.value, 0, 0, '0);
    wait_idle();
    `TB_CHECK({what, ": home ID of the second atomic"}, first_id, env.rn[b].last_dbid)
    `TB_CHECK({what, ": RespErr of the second atomic"}, RESPERR_OK, env.rn[b].last_atomic_err)
    old = atomic_store(second.op) ? '0 : last_old(b);
    check_line(k, n + 7);
    if (!same_line) check_line(k_second, n + 9);
  endtask

  function atomic_step_t step(req_op_e op, int size, int offset, logic [255:0] value);
    atomic_step_t s;
    s.op = op;
    s.size = size;
    s.offset = offset;
    s.value = value;
    return s;
  endfunction

  task t_atomic_clear_be_operand();
    atomic_step_t set_high = step(REQ_ATOMIC_STORE_SET, 3, 32, 256'h5555_5555_5555_5555);
    atomic_step_t set_low = step(REQ_ATOMIC_STORE_SET, 3, 0, 256'h5555_5555_5555_5555);
    atomic_step_t add_high = step(REQ_ATOMIC_LOAD_ADD, 3, 32, 256'h5555_5555_5555_5555);
    atomic_step_t swap = step(REQ_ATOMIC_SWAP, 1, 34, 256'hc33c);
    logic [127:0] old;
    longint unsigned k = 101000;
    atomics_on();
    mem_latency(20, 60);

    // EOR with zero leaves the byte as it was
    atomic_pair(set_high, step(REQ_ATOMIC_STORE_EOR, 0, 35, 256'hff), 0, k, 0, old);
    atomic_pair(set_low, step(REQ_ATOMIC_STORE_EOR, 0, 3, 256'hff), 0, k + 10, 1, old);
    atomic_pair(add_high, step(REQ_ATOMIC_LOAD_EOR, 0, 35, 256'hff), 0, k + 20, 2, old);

    // UMIN with zero writes zero
    atomic_pair(set_high, step(REQ_ATOMIC_LOAD_UMIN, 1, 34, 256'hffff), 0, k + 30, 3, old);

    // The swap leaves 0x3C at 0x22 and its row holds 0x3C 0xC3 there. A compare of zero fails,
    // so nothing is written and the old 0x3C comes back.
    atomic_pair(swap, step(REQ_ATOMIC_COMPARE, 1, 34, 256'hffff), 1, k + 40, 4, old);
    `TB_CHECK("AtomicCompare with clear BE: old value", 8'h3c, old[7:0])
  endtask

  // ------------------------------------------------------------------
  // Q owns line L in an O entry beside a sharer R1, then gives it up: by Evict after a ReadOnce
  // that Q answered without a forward, keeping SC, or by WriteBackFull from SD. The entry is
  // then S with R1 alone, so a later read is served from memory and snoops nobody.

  task t_evict_o_owner();
    req_op_e reads[4] = '{REQ_READ_SHARED, REQ_READ_CLEAN, REQ_READ_NOT_SHARED_DIRTY, REQ_READ_ONCE};
    longint unsigned k = 102000;
    int n = 0;
    mem_latency(20, 60);
    for (int evict = 1; evict >= 0; evict--)
      foreach (reads[i]) begin
        int q = n % NUM_RN;
        int r1 = (n + 8) % NUM_RN;
        int r3 = (n + 16) % NUM_RN;
        int r4 = (n + 24) % NUM_RN;
        longint snoops;
        longint dmt;
        int mem_reads;
        string what = $sformatf("%s after %s by the O owner", reads[i].name(), evict ? "Evict" : "WriteBackFull");
        if (!evict && reads[i] != REQ_READ_SHARED) continue;

        // O, owner Q, {Q, R1}
        make_holder(q, q, k, ST_UD);
        env.rn[r1].cmd_req(REQ_READ_CLEAN, k);
        wait_idle();
        expect_state(q, k, ST_SD);
        expect_state(r1, k, ST_SC);

        if (evict) begin
          // Q writes its line to memory with the ReadOnce and keeps SC, so the entry stays O
          env.rn[q].fwd_decline[k_line(k)] = 1;
          env.rn[r3].cmd_req(REQ_READ_ONCE, k);
          wait_idle();
          `TB_CHECK({what, ": forward declined"}, 0, env.rn[q].fwd_decline.size())
          expect_state(q, k, ST_SC);
          env.rn[q].cmd_req(REQ_EVICT, k);
        end else begin
          env.rn[q].cmd_req(REQ_WRITE_BACK_FULL, k);
        end
        wait_idle();
        expect_state(q, k, ST_I);

        snoops = env.sb.snoops;
        dmt = env.sb.dmt_reads;
        mem_reads = mem_reads_of(k_line(k));
        env.rn[r4].cmd_req(reads[i], k, n % NUM_CLASS, n % NUM_PART);
        wait_idle();
        `TB_CHECK({what, ": snoops"}, snoops, env.sb.snoops)
        `TB_CHECK({what, ": memory reads"}, mem_reads + 1, mem_reads_of(k_line(k)))
        if (!env.axi_build) `TB_CHECK({what, ": DMT reads"}, dmt + 1, env.sb.dmt_reads)
        expect_state(r4, k, reads[i] == REQ_READ_ONCE ? ST_I : ST_SC);
        expect_state(r1, k, ST_SC);

        flush_line(k);
        check_line(k, n + 5);
        k++;
        n++;
      end
  endtask

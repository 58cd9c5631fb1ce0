// One requester against an idle home, and the latency budgets on both builds

  localparam int SMOKE_RN = 2;
  localparam int SMOKE_CLASS = 1;
  localparam int READ_BUDGET = 9;
  localparam int ACK_BUDGET = 2;
  localparam int GRANT_BUDGET = 2;

  // A retire that takes a partition below its maximum reaches the arbiter one
  // cycle later than one that frees an ID in an open partition.
  localparam int MAXIMUM_EXTRA = 1;

  // Shared pool with every minimum quota at 0, and QUOTA_MAX(0) after reset
  localparam int POOL_IDS = 84;
  localparam int REQUEST_IDS = 88;

  function int line_reads(longint unsigned k);
    if (env.axi_build) return env.axi.reads_of.exists(k_line(k)) ? env.axi.reads_of[k_line(k)] : 0;
    return env.sub.reads_of.exists(k_line(k)) ? env.sub.reads_of[k_line(k)] : 0;
  endfunction

  function int line_writes(longint unsigned k);
    if (env.axi_build) return env.axi.writes_of.exists(k_line(k)) ? env.axi.writes_of[k_line(k)] : 0;
    return env.sub.writes_of.exists(k_line(k)) ? env.sub.writes_of[k_line(k)] : 0;
  endfunction

  // A read of a line no cache holds: one memory read, UC, and in MESH a DMT
  // ReadNoSnp straight to the requester
  task smoke_read(string name, longint unsigned k, output longint latency);
    int reads = line_reads(k);
    env.sb.dmt_latency_last = -1;
    env.rn[SMOKE_RN].cmd_req(REQ_READ_SHARED, k, SMOKE_CLASS);
    wait_idle();
    expect_state(SMOKE_RN, k, ST_UC);
    `TB_CHECK({name, ": memory reads"}, reads + 1, line_reads(k))
    latency = env.sb.dmt_latency_last;
    if (env.axi_build) return;
    `TB_CHECK({name, ": TXREQ opcode"}, REQ_READ_NO_SNP, env.sb.txreq_last.opcode)
    `TB_CHECK({name, ": TXREQ address"}, line_pa(k), env.sb.txreq_last.addr)
    `TB_CHECK({name, ": TXREQ ReturnNID"}, rn_nid(SMOKE_RN), env.sb.txreq_last.return_nid)
    `TB_CHECK({name, ": TXREQ ReturnResp"}, RESP_UC, env.sb.txreq_last.return_resp)
    `TB_ASSERT({name, ": TXREQ TxnID is a request ID"}, env.sb.txreq_last.txn_id < REQUEST_IDS)
    `TB_ASSERT({name, ": latency measured"}, latency >= 0)
  endtask

  // A non-copyback write with no other holder: one memory write, Comp_I with
  // the given RespErr, or no write at all for a failed exclusive
  task smoke_write(string name, req_op_e op, longint unsigned k, logic [63:0] mask, bit excl,
                   resperr_e err);
    int writes = line_writes(k);
    env.sb.comp_last = '0;
    env.rn[SMOKE_RN].cmd_req(op, k, SMOKE_CLASS, 0, 6, 0, excl, mask);
    wait_idle();
    `TB_CHECK({name, ": Comp TgtID"}, rn_nid(SMOKE_RN), env.sb.comp_last.tgt_id)
    `TB_CHECK({name, ": Comp Resp"}, RESP_I, env.sb.comp_last.resp)
    `TB_CHECK({name, ": Comp RespErr"}, err, env.sb.comp_last.resp_err)
    if (excl) `TB_CHECK({name, ": exclusive outcome"}, err, env.rn[SMOKE_RN].last_excl)
    if (excl && err != RESPERR_EXOK) begin
      `TB_CHECK({name, ": memory writes"}, writes, line_writes(k))
      return;
    end
    `TB_CHECK({name, ": memory writes"}, writes + 1, line_writes(k))
    if (!env.axi_build)
      `TB_CHECK({name, ": memory write opcode"}, mask == '1 ? REQ_WRITE_NO_SNP_FULL : REQ_WRITE_NO_SNP_PTL,
                env.sb.txreq_last.opcode)
  endtask

  // Sent raw, because our requester model sends CleanUnique only from SC or SD
  task smoke_raw_dataless(string name, req_op_e op, longint unsigned k, bit excl, resp_e resp,
                          resperr_e err);
    req_flit_t f = raw_req(op, 6, line_pa(k));
    int txn;
    f.qos = qos_t'({2'(SMOKE_CLASS), 2'b00});
    f.excl = excl;
    f.exp_comp_ack = op inside {REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE};
    send_raw(SMOKE_RN, f, txn);
    wait_idle();
    `TB_ASSERT({name, ": Comp received"}, env.rn[SMOKE_RN].raw_comp.exists(txn))
    `TB_CHECK({name, ": Comp Resp"}, resp, env.rn[SMOKE_RN].raw_comp[txn].resp)
    `TB_CHECK({name, ": Comp RespErr"}, err, env.rn[SMOKE_RN].raw_comp[txn].resp_err)
  endtask

  task smoke_dataless(string name, req_op_e op, longint unsigned k, resp_e resp);
    env.sb.comp_last = '0;
    env.rn[SMOKE_RN].cmd_req(op, k, SMOKE_CLASS);
    wait_idle();
    `TB_CHECK({name, ": Comp TgtID"}, rn_nid(SMOKE_RN), env.sb.comp_last.tgt_id)
    `TB_CHECK({name, ": Comp Resp"}, resp, env.sb.comp_last.resp)
    `TB_CHECK({name, ": Comp RespErr"}, RESPERR_OK, env.sb.comp_last.resp_err)
  endtask

  task t_smoke();
    longint unsigned k = 70000;
    longint read_latency;
    longint latency;
    longint ack_to_grant;
    longint ack_to_free;
    longint grants;
    longint retries;
    int accepted;
    int writes;
    bit retried;
    rsp_flit_t ack;
    rsp_flit_t stray;
    longint snoops = env.sb.snoops;
    mem_latency(20, 20);

    // Filter-missing read, then a writeback and a read of the written line
    smoke_read("read_shared_miss", k, read_latency);
    env.rn[SMOKE_RN].cmd_simple(tb_rn::CMD_STORE, k);
    writes = line_writes(k);
    env.rn[SMOKE_RN].cmd_req(REQ_WRITE_BACK_FULL, k, SMOKE_CLASS);
    wait_idle();
    `TB_CHECK("write_back_full: memory writes", writes + 1, line_writes(k))
    expect_state(SMOKE_RN, k, ST_I);
    smoke_read("read_after_write_back", k, latency);

    // Non-copyback writes, whole and partial
    smoke_write("write_no_snp_full", REQ_WRITE_NO_SNP_FULL, k + 10, '1, 0, RESPERR_OK);
    smoke_write("write_no_snp_ptl", REQ_WRITE_NO_SNP_PTL, k + 10, 64'h0000_00ff_0000_ff0f, 0, RESPERR_OK);
    smoke_write("write_unique_full", REQ_WRITE_UNIQUE_FULL, k + 11, '1, 0, RESPERR_OK);
    smoke_write("write_unique_ptl", REQ_WRITE_UNIQUE_PTL, k + 11, 64'hf000_0000_0000_0001, 0, RESPERR_OK);
    smoke_write("write_no_snp_ptl_every_byte", REQ_WRITE_NO_SNP_PTL, k + 12, '1, 0, RESPERR_OK);

    // Exclusives: the first CleanUnique passes and clears the monitor, so
    // the next exclusives on the line fail and write nothing
    env.rn[SMOKE_RN].cmd_req(REQ_READ_SHARED, k + 13, SMOKE_CLASS);
    env.rn[SMOKE_RN].cmd_req(REQ_READ_SHARED, k + 14, SMOKE_CLASS, 0, 6, 0, 1);
    wait_idle();
    smoke_raw_dataless("clean_unique_excl_pass", REQ_CLEAN_UNIQUE, k + 14, 1, RESP_UC, RESPERR_EXOK);
    smoke_raw_dataless("clean_unique_excl_fail", REQ_CLEAN_UNIQUE, k + 14, 1, RESP_SC, RESPERR_OK);
    smoke_raw_dataless("clean_unique", REQ_CLEAN_UNIQUE, k + 13, 0, RESP_UC, RESPERR_OK);
    smoke_write("write_no_snp_excl_fail", REQ_WRITE_NO_SNP_FULL, k + 14, '1, 1, RESPERR_OK);
    env.rn[SMOKE_RN].cmd_req(REQ_READ_NO_SNP, k + 15, SMOKE_CLASS, 0, 6, 0, 1);
    wait_idle();
    smoke_write("write_no_snp_excl_pass", REQ_WRITE_NO_SNP_PTL, k + 15, 64'h0000_0000_0000_00f0, 1,
                RESPERR_EXOK);

    // Upgrades and maintenance with no other holder
    smoke_dataless("make_unique", REQ_MAKE_UNIQUE, k + 16, RESP_UC);
    expect_state(SMOKE_RN, k + 16, ST_UD);
    env.rn[SMOKE_RN].cmd_req(REQ_READ_SHARED, k + 17, SMOKE_CLASS);
    wait_idle();
    smoke_dataless("clean_shared_owner", REQ_CLEAN_SHARED, k + 17, RESP_I);
    smoke_dataless("clean_shared_miss", REQ_CLEAN_SHARED, k + 18, RESP_I);
    smoke_dataless("clean_invalid", REQ_CLEAN_INVALID, k + 18, RESP_I);
    smoke_dataless("make_invalid", REQ_MAKE_INVALID, k + 19, RESP_I);
    `TB_CHECK("snoops for lines only one requester holds", snoops, env.sb.snoops)
    `TB_CHECK("o_irq after the flows", 0, vif.irq)

    // Fill the shared pool with reads whose CompAck is held back, one at a
    // time, until a RetryAck
    k += 1000;
    env.rn[SMOKE_RN].hold_acks = 1;
    retries = env.sb.retries[SMOKE_CLASS];
    accepted = 0;
    retried = 0;
    while (!retried) begin
      longint start = tb_ctx::cycle;
      if (accepted > POOL_IDS) tb_ctx::fail($sformatf("no RetryAck after %0d reads", accepted));
      env.rn[SMOKE_RN].cmd_req(REQ_READ_SHARED, k + longint'(accepted), SMOKE_CLASS);
      do begin
        @(negedge vif.clk);
        if (tb_ctx::cycle - start > 2000) tb_ctx::fail($sformatf("read %0d of the fill never finished", accepted));
      end while (env.rn[SMOKE_RN].cmds.size() != 0 ||
                 (env.rn[SMOKE_RN].ot.size() != 0 && env.rn[SMOKE_RN].retry_queue.size() == 0));
      if (env.rn[SMOKE_RN].retry_queue.size() != 0) retried = 1;
      else accepted++;
    end
    `TB_CHECK("reads accepted before the first RetryAck", POOL_IDS, accepted)
    `TB_CHECK("RetryAcks of the class", retries + 1, env.sb.retries[SMOKE_CLASS])

    // One CompAck frees an ID, which the arbiter grants to the waiting retry
    grants = env.sb.grants[SMOKE_CLASS];
    ack = env.rn[SMOKE_RN].acks_held.pop_front();
    tb_ctx::retire_cycle.delete(int'(ack.txn_id));
    env.mesh.send_rsp(ack);
    begin
      longint start = tb_ctx::cycle;
      while (env.sb.grants[SMOKE_CLASS] == grants) begin
        @(negedge vif.clk);
        if (tb_ctx::cycle - start > 1000) tb_ctx::fail("no PCrdGrant after the CompAck");
      end
    end
    `TB_CHECK("CompAck on RXRSP before the grant", ack.txn_id, env.sb.ack_txn)
    ack_to_grant = env.sb.grant_cycle - env.sb.ack_cycle;
    `TB_ASSERT("retire of the acknowledged ID seen", tb_ctx::retire_cycle.exists(int'(ack.txn_id)))
    ack_to_free = tb_ctx::retire_cycle[int'(ack.txn_id)] + 1 - env.sb.ack_cycle;

    // The credited read and every held read complete
    while (env.rn[SMOKE_RN].ot.size() != 0) @(negedge vif.clk);
    `TB_CHECK("retried reads left", 0, env.rn[SMOKE_RN].retry_queue.size())
    env.rn[SMOKE_RN].hold_acks = 0;
    while (env.rn[SMOKE_RN].acks_held.size() != 0) env.mesh.send_rsp(env.rn[SMOKE_RN].acks_held.pop_front());
    wait_idle();
    `TB_CHECK("snoops after the fill", snoops, env.sb.snoops)
    `TB_CHECK("o_irq after the fill", 0, vif.irq)

    if (env.axi_build) begin
      $display("FIGURE smoke AXI: RXREQ flit to TXREQ flit not measured, the AXI build reads memory on AR (budget %0d applies to MESH)",
               READ_BUDGET);
    end else begin
      $display("FIGURE smoke MESH: RXREQ flit to TXREQ flit for a filter-missing read %0d cycles (budget %0d)",
               read_latency, READ_BUDGET);
      if (read_latency > READ_BUDGET)
        tb_ctx::fail($sformatf("RXREQ to TXREQ took %0d cycles, budget %0d", read_latency, READ_BUDGET));
      tb_ctx::checks++;
    end
    // An ID can be allocated again in the cycle after its retire
    $display("FIGURE smoke %s: CompAck on RXRSP to ID reusable %0d cycles (budget %0d)", tb_ctx::variant,
             ack_to_free, ACK_BUDGET);
    if (ack_to_free > ACK_BUDGET)
      tb_ctx::fail($sformatf("CompAck to ID reusable took %0d cycles, budget %0d", ack_to_free, ACK_BUDGET));
    tb_ctx::checks++;
    $display("FIGURE smoke %s: CompAck on RXRSP to PCrdGrant on TXRSP %0d cycles (budget %0d: CompAck to ID reusable %0d, partition leaving its maximum %0d, ID to grant %0d)",
             tb_ctx::variant, ack_to_grant, ACK_BUDGET + MAXIMUM_EXTRA + GRANT_BUDGET, ACK_BUDGET,
             MAXIMUM_EXTRA, GRANT_BUDGET);
    if (ack_to_grant > ACK_BUDGET + MAXIMUM_EXTRA + GRANT_BUDGET)
      tb_ctx::fail($sformatf("CompAck to PCrdGrant took %0d cycles, budget %0d", ack_to_grant,
                             ACK_BUDGET + MAXIMUM_EXTRA + GRANT_BUDGET));
    tb_ctx::checks++;

    // A CompAck on a back-invalidation ID is logged as unexpected
    stray = '0;
    stray.tgt_id = HOME_NID;
    stray.src_id = rn_nid(SMOKE_RN);
    stray.txn_id = txn_t'(BINV_ID_BASE + 2);
    stray.opcode = RSP_COMP_ACK;
    env.mesh.send_rsp(stray);
    cycles(40);
    wait_idle();
    `TB_CHECK("o_irq after a CompAck on a back-invalidation ID", 1, vif.irq)
    expect_log("CompAck on a back-invalidation ID", ERR_UNEXPECTED_RSP, ERR_SRC_TRACKER, rn_nid(SMOKE_RN), '0,
               BINV_ID_BASE + 2);
  endtask

  // Wait until requester r holds n CompAcks back
  task wait_acks_held(int r, int n);
    longint start = tb_ctx::cycle;
    while (env.rn[r].acks_held.size() < n) begin
      @(negedge vif.clk);
      if (tb_ctx::cycle - start > 4000)
        tb_ctx::fail($sformatf("requester %0d holds %0d CompAcks, expected %0d", r, env.rn[r].acks_held.size(), n));
    end
  endtask

  // CompAck retires in the cycle after the port while writes retire through
  // the scheduler, and a CompAck whose TxnID names an entry only in its low bits
  task t_compack_retire();
    localparam int STRAY_RN = 3;
    localparam int READERS = 8;
    localparam int READS_EACH = 4;
    localparam int WRITERS = 16;
    localparam int WRITES_EACH = 6;
    logic [11:0] high_bits[3] = '{12'h080, 12'h100, 12'h800};
    longint unsigned k = 90000;
    rsp_flit_t ack;
    rsp_flit_t stray;
    rsp_flit_t released[$];
    longint worst = 0;
    longint beside_held;
    mem_latency(20, 60);

    // A stray with a TxnID above the ID range is logged and retires nothing
    env.rn[STRAY_RN].hold_acks = 1;
    env.rn[STRAY_RN].cmd_req(REQ_READ_SHARED, k, SMOKE_CLASS);
    wait_acks_held(STRAY_RN, 1);
    ack = env.rn[STRAY_RN].acks_held.pop_front();
    tb_ctx::retire_cycle.delete(int'(ack.txn_id));
    foreach (high_bits[i]) begin
      stray = ack;
      stray.txn_id = ack.txn_id | txn_t'(high_bits[i]);
      env.mesh.send_rsp(stray);
      cycles(20);
      `TB_ASSERT($sformatf("no retire of ID %0d on a CompAck with TxnID %h", ack.txn_id, stray.txn_id),
                 !tb_ctx::retire_cycle.exists(int'(ack.txn_id)))
      expect_log($sformatf("CompAck with TxnID %h", stray.txn_id), ERR_UNEXPECTED_RSP, ERR_SRC_TRACKER,
                 rn_nid(STRAY_RN), '0, int'(stray.txn_id));
    end
    env.rn[STRAY_RN].hold_acks = 0;
    env.mesh.send_rsp(ack);
    wait_idle();
    `TB_ASSERT("retire after the real CompAck", tb_ctx::retire_cycle.exists(int'(ack.txn_id)))
    `TB_CHECK("CompAck to ID reusable after the strays", ACK_BUDGET,
              tb_ctx::retire_cycle[int'(ack.txn_id)] + 1 - env.sb.ack_cycle_of[int'(ack.txn_id)])

    // Reads of fresh lines wait for their CompAcks, which we hold back
    k += 100;
    for (int r = 0; r < READERS; r++) begin
      env.rn[r].hold_acks = 1;
      for (int i = 0; i < READS_EACH; i++) env.rn[r].cmd_req(REQ_READ_SHARED, k++, r % NUM_CLASS);
    end
    for (int r = 0; r < READERS; r++) wait_acks_held(r, READS_EACH);

    // Writes keep IDs going idle while the held CompAcks arrive in a burst
    for (int r = NUM_RN - WRITERS; r < NUM_RN; r++)
      for (int i = 0; i < WRITES_EACH; i++) env.rn[r].cmd_req(REQ_WRITE_NO_SNP_FULL, k++, r % NUM_CLASS);
    cycles(150);
    beside_held = tb_ctx::ack_beside_held;
    for (int r = 0; r < READERS; r++) begin
      env.rn[r].hold_acks = 0;
      while (env.rn[r].acks_held.size() != 0) begin
        ack = env.rn[r].acks_held.pop_front();
        tb_ctx::retire_cycle.delete(int'(ack.txn_id));
        released.push_back(ack);
        env.mesh.send_rsp(ack);
      end
    end

    // Every CompAck that was the last thing owed frees its ID within the
    // budget. The writes reuse the freed IDs, so each first retire is taken
    // in the cycle it is seen.
    begin
      longint start = tb_ctx::cycle;
      int measured = 0;
      bit seen[int];
      while (measured < released.size()) begin
        @(negedge vif.clk);
        if (tb_ctx::cycle - start > 2000) tb_ctx::fail($sformatf("%0d of %0d released CompAcks retired nothing",
                                                                  released.size() - measured, released.size()));
        foreach (released[i]) begin
          int id = int'(released[i].txn_id);
          longint took;
          if (seen.exists(id) || !tb_ctx::retire_cycle.exists(id)) continue;
          seen[id] = 1;
          measured++;
          took = tb_ctx::retire_cycle[id] + 1 - env.sb.ack_cycle_of[id];
          if (took > worst) worst = took;
        end
      end
    end
    wait_idle();
    beside_held = tb_ctx::ack_beside_held - beside_held;
    $display("FIGURE compack_retire %s: worst CompAck to ID reusable over %0d held CompAcks %0d cycles (budget %0d), %0d of them beside a waiting scheduled retire",
             tb_ctx::variant, released.size(), worst, ACK_BUDGET, beside_held);
    if (worst > ACK_BUDGET)
      tb_ctx::fail($sformatf("CompAck to ID reusable took %0d cycles, budget %0d", worst, ACK_BUDGET));
    tb_ctx::checks++;
    `TB_ASSERT("a CompAck retire met a waiting scheduled retire", beside_held > 0)
  endtask

  // Filter-missing reads from eight requesters at once. Their flits reach
  // RXREQ on consecutive cycles, so their lookups and memory requests follow
  // each other cycle by cycle. Line k has PA[10], the filter bank, in bit 0,
  // so consecutive lines alternate banks and must each leave on TXREQ within
  // the read budget. A second round puts all eight sets in one bank, where
  // the lookup writes fill that bank's write queue and hold up its reads.
  // It has no budget, and its worst latency is printed.
  task t_read_miss_back_to_back();
    localparam int READERS = 8;
    longint unsigned first = 72000;
    longint unsigned one_bank = 73000;
    longint reads = env.sb.dmt_reads;
    longint alternating;
    mem_latency(20, 20);
    env.sb.dmt_latency_max = -1;
    for (int r = 0; r < READERS; r++) env.rn[r].cmd_req(REQ_READ_SHARED, first + r, SMOKE_CLASS);
    wait_idle();
    for (int r = 0; r < READERS; r++) expect_state(r, first + r, ST_UC);
    alternating = env.sb.dmt_latency_max;

    // Same bank
    env.sb.dmt_latency_max = -1;
    for (int r = 0; r < READERS; r++) env.rn[r].cmd_req(REQ_READ_SHARED, one_bank + 2 * r, SMOKE_CLASS);
    wait_idle();
    for (int r = 0; r < READERS; r++) expect_state(r, one_bank + 2 * r, ST_UC);
    if (env.axi_build) begin
      $display("FIGURE read_miss_back_to_back AXI: RXREQ flit to TXREQ flit not measured, the AXI build reads memory on AR");
      return;
    end
    `TB_CHECK("DMT reads sent", reads + 2 * READERS, env.sb.dmt_reads)
    $display("FIGURE read_miss_back_to_back MESH: RXREQ flit to TXREQ flit %0d cycles at worst over %0d back-to-back reads alternating filter banks (budget %0d)",
             alternating, READERS, READ_BUDGET);
    $display("FIGURE read_miss_back_to_back MESH: RXREQ flit to TXREQ flit %0d cycles at worst over %0d back-to-back reads in one filter bank (no budget)",
             env.sb.dmt_latency_max, READERS);
    `TB_ASSERT("latency measured", alternating >= 0 && env.sb.dmt_latency_max >= 0)
    if (alternating > READ_BUDGET)
      tb_ctx::fail($sformatf("a back-to-back read took %0d cycles to TXREQ, budget %0d",
                             alternating, READ_BUDGET));
    tb_ctx::checks++;
  endtask

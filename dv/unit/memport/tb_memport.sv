// Memory port (MESH) directed testbench
//
// Each case drives requests and subordinate messages by hand and checks the
// TXREQ flits, data sends, done pulses and error events against values
// written out from the memory port's rules.
module tb_memport;
  import ahn_pkg::*;

  localparam longint WATCHDOG_CYCLES = 20000;
  localparam node_t HOME = 8'h50;
  localparam node_t SN = 8'h60;

  typedef struct packed {
    longint    cycle;
    req_flit_t flit;
  } txreq_event_t;

  logic       clk;
  logic       rst_n;
  logic       trk_req_valid;
  mem_req_t   trk_req;
  logic       trk_req_ready;
  logic       binv_req_valid;
  mem_req_t   binv_req;
  logic       binv_req_ready;
  logic       done_valid;
  mem_done_t  done;
  logic       txreq_valid;
  req_flit_t  txreq;
  logic       txreq_ready;
  logic       rxrsp_valid;
  rsp_flit_t  rxrsp;
  logic       rxdat_valid;
  dat_flit_t  rxdat;
  logic       send_valid;
  dat_send_t  send;
  logic       send_ready;
  logic       sent_valid;
  dat_sent_t  sent;
  logic       retire_valid;
  retire_t    retire;
  logic       found_valid;
  hazard_found_t found;
  logic [NUM_PART-1:0] debt;
  logic [NUM_REQ_ID-1:0][NUM_PART-1:0] waiter_part;
  logic [NUM_REQ_ID-1:0][NUM_PART-1:0] waiter_top;
  logic       issue_valid;
  mem_req_t   issue;
  id_mask_t   expect_mem;
  cfg_t       cfg;
  err_event_t err;

  ahn_memport_mesh dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_home_nid       (HOME),
      .i_sn_nid         (SN),
      .i_trk_req_valid  (trk_req_valid),
      .i_trk_req        (trk_req),
      .o_trk_req_ready  (trk_req_ready),
      .i_binv_req_valid (binv_req_valid),
      .i_binv_req       (binv_req),
      .o_binv_req_ready (binv_req_ready),
      .o_done_valid     (done_valid),
      .o_done           (done),
      .o_txreq_valid    (txreq_valid),
      .o_txreq          (txreq),
      .i_txreq_ready    (txreq_ready),
      .i_rxrsp_valid    (rxrsp_valid),
      .i_rxrsp          (rxrsp),
      .i_rxdat_valid    (rxdat_valid),
      .i_rxdat          (rxdat),
      .o_send_valid     (send_valid),
      .o_send           (send),
      .i_send_ready     (send_ready),
      .i_sent_valid     (sent_valid),
      .i_sent           (sent),
      .i_retire_valid   (retire_valid),
      .i_retire         (retire),
      .i_found_valid    (found_valid),
      .i_found          (found),
      .i_waiter_part    (waiter_part),
      .i_waiter_top     (waiter_top),
      .o_debt           (debt),
      .o_issue_valid    (issue_valid),
      .o_issue          (issue),
      .o_expect_mem_data(expect_mem),
      .i_cfg            (cfg),
      .o_err            (err)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  longint       cycle;
  int unsigned  passed;
  string        phase;
  txreq_event_t txreq_log   [     $];
  mem_done_t    done_log    [     $];
  err_event_t   err_log     [     $];
  dat_send_t    send_log    [     $];
  longint       accept_cycle[NUM_ID];
  longint       issue_cycle [NUM_ID];
  longint       debt_rise   [NUM_PART];
  longint       debt_fall   [NUM_PART];
  longint       min_rate_set[NUM_PART];
  logic [15:0]  min_rate_before[NUM_PART];
  logic [NUM_PART-1:0] debt_before;
  logic [NUM_PART-1:0] debt_seen;
  longint       txreq_first [NUM_ID];

  // Monitor
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "%s: watchdog", phase);
    if (rst_n) begin
      if (trk_req_valid && trk_req_ready) accept_cycle[trk_req.id] = cycle;
      if (binv_req_valid && binv_req_ready) accept_cycle[binv_req.id] = cycle;
      if (issue_valid) issue_cycle[issue.id] = cycle;
      for (int p = 0; p < NUM_PART; p++) begin
        if (debt[p] && !debt_before[p]) debt_rise[p] = cycle;
        if (!debt[p] && debt_before[p]) debt_fall[p] = cycle;
        if (cfg.bucket_min_rate[p] != min_rate_before[p]) min_rate_set[p] = cycle;
        min_rate_before[p] = cfg.bucket_min_rate[p];
      end
      debt_before = debt;
      debt_seen = debt_seen | debt;
      if (txreq_valid && txreq_first[txreq.txn_id[ID_W-1:0]] < 0) begin
        txreq_first[txreq.txn_id[ID_W-1:0]] = cycle;
      end
      if (txreq_valid && txreq_ready) txreq_log.push_back('{cycle: cycle, flit: txreq});
      if (send_valid && send_ready) send_log.push_back(send);
      if (done_valid) done_log.push_back(done);
      if (err.valid) err_log.push_back(err);
    end
  end

  task automatic step(input int count = 1);
    repeat (count) @(posedge clk);
  endtask

  function automatic mem_req_t make_req(input int id, input mem_op_e op, input line_t line);
    mem_req_t request;
    request = '0;
    request.id = id_t'(id);
    request.op = op;
    request.line = line;
    request.part_id = part_t'(id % NUM_PART);
    request.qos = qos_t'(32'hc - (id % 4));
    request.return_nid = 8'h07;
    request.return_txn_id = txn_t'(32'h800 + id);
    request.return_resp = RESP_SC;
    return request;
  endfunction

  task automatic push(input bit binv, input mem_req_t request);
    if (binv) begin
      binv_req_valid <= 1'b1;
      binv_req <= request;
      do @(posedge clk); while (!binv_req_ready);
      binv_req_valid <= 1'b0;
    end else begin
      trk_req_valid <= 1'b1;
      trk_req <= request;
      do @(posedge clk); while (!trk_req_ready);
      trk_req_valid <= 1'b0;
    end
  endtask

  task automatic subordinate_rsp(input rsp_op_e opcode, input int id, input node_t src,
                                 input txn_t dbid, input resperr_e resp_err);
    rxrsp_valid <= 1'b1;
    rxrsp <= '0;
    rxrsp.opcode <= opcode;
    rxrsp.txn_id <= txn_t'(id);
    rxrsp.src_id <= src;
    rxrsp.tgt_id <= HOME;
    rxrsp.dbid <= dbid;
    rxrsp.resp_err <= resp_err;
    step();
    rxrsp_valid <= 1'b0;
  endtask

  task automatic read_beat(input int id, input int beat, input resperr_e resp_err,
                           input node_t src = SN);
    rxdat_valid <= 1'b1;
    rxdat <= '0;
    rxdat.opcode <= DAT_COMP_DATA;
    rxdat.txn_id <= txn_t'(id);
    rxdat.src_id <= src;
    rxdat.data_id <= dataid_t'(beat);
    rxdat.be <= '1;
    rxdat.resp_err <= resp_err;
    step();
    rxdat_valid <= 1'b0;
  endtask

  task automatic data_sent(input int id, input int client);
    sent_valid <= 1'b1;
    sent.id <= id_t'(id);
    sent.client <= 2'(client);
    step();
    sent_valid <= 1'b0;
  endtask

  // Retire driver
  //
  // Retires driven from the calling process with nonblocking assignments on
  // consecutive cycles reached the port only in part in Verilator, so we queue
  // them and drive them on the falling edge. The port still sees each one in
  // the cycle after the call, and one per cycle.
  id_t retire_queue[$];

  always @(negedge clk) begin
    retire_valid = retire_queue.size() != 0;
    retire = '0;
    if (retire_valid) retire.id = retire_queue.pop_front();
  end

  task automatic retire_id(input int id);
    retire_queue.push_back(id_t'(id));
    step();
  endtask

  task automatic expect_true(input bit condition, input string what);
    if (!condition) $fatal(1, "%s: expected %s", phase, what);
    passed++;
  endtask

  // Expected TXREQ flit of a request
  function automatic req_flit_t want_txreq(input mem_req_t request);
    req_flit_t flit;
    flit = '0;
    flit.qos = request.qos;
    flit.tgt_id = SN;
    flit.src_id = HOME;
    flit.txn_id = txn_t'(request.id);
    flit.size = 3'd6;
    flit.addr = {request.line, 6'd0};
    flit.part_id = request.part_id;
    case (request.op)
      MEM_READ_DMT: begin
        flit.opcode = REQ_READ_NO_SNP;
        flit.return_nid = request.return_nid;
        flit.return_txn_id = request.return_txn_id;
        flit.return_resp = request.return_resp;
      end
      MEM_READ_HOME: begin
        flit.opcode = REQ_READ_NO_SNP;
        flit.return_nid = HOME;
        flit.return_txn_id = txn_t'(request.id);
      end
      MEM_WRITE_FULL: flit.opcode = REQ_WRITE_NO_SNP_FULL;
      default: flit.opcode = REQ_WRITE_NO_SNP_PTL;
    endcase
    return flit;
  endfunction

  task automatic check_txreq(input mem_req_t request);
    txreq_event_t seen;
    req_flit_t want;
    int waited;
    waited = 0;
    while (txreq_log.size() == 0) begin
      step();
      if (++waited > 20) $fatal(1, "%s: no TXREQ for ID %0d", phase, request.id);
    end
    seen = txreq_log.pop_front();
    want = want_txreq(request);
    // The home read's ReturnResp is not part of the contract
    if (request.op == MEM_READ_HOME) want.return_resp = seen.flit.return_resp;
    if (seen.flit != want) begin
      $fatal(1, "%s: TXREQ for ID %0d expected %h, seen %h", phase, request.id, want, seen.flit);
    end
    passed++;
  endtask

  task automatic check_latency(input int id);
    longint latency;
    latency = txreq_first[id] - accept_cycle[id];
    if (latency != 1) begin
      $fatal(1, "%s: ID %0d took %0d cycles from acceptance to TXREQ valid", phase, id, latency);
    end
    $display("tb_memport: request to TXREQ valid took %0d cycles", latency);
    passed++;
  endtask

  task automatic check_done(input int id, input mem_op_e op, input bit want_err, input int limit);
    mem_done_t seen;
    int waited;
    waited = 0;
    while (done_log.size() == 0) begin
      step();
      if (++waited > limit) $fatal(1, "%s: no done for ID %0d", phase, id);
    end
    seen = done_log.pop_front();
    if (seen.id != id_t'(id) || seen.op != op || seen.err != want_err) begin
      $fatal(1, "%s: done expected id %0d op %0d err %0b, seen id %0d op %0d err %0b", phase, id,
             op, want_err, seen.id, seen.op, seen.err);
    end
    passed++;
  endtask

  task automatic check_no_done(input int cycles);
    step(cycles);
    if (done_log.size() != 0) $fatal(1, "%s: early done for ID %0d", phase, done_log[0].id);
    passed++;
  endtask

  // A memory error also logs the line address of the failed request
  task automatic check_err(input err_code_e code, input int txn, input int limit,
                           input bit want_addr = 1'b0, input pa_t addr = '0);
    err_event_t seen;
    int waited;
    waited = 0;
    while (err_log.size() == 0) begin
      step();
      if (++waited > limit) $fatal(1, "%s: no error event %0d", phase, code);
    end
    seen = err_log.pop_front();
    if (seen.code != code || seen.txn_id != txn_t'(txn)) begin
      $fatal(1, "%s: error expected code %0d txn %0d, seen code %0d txn %0d", phase, code, txn,
             seen.code, seen.txn_id);
    end
    if (want_addr && seen.addr != addr) begin
      $fatal(1, "%s: error address expected %h, seen %h", phase, addr, seen.addr);
    end
    passed++;
  endtask

  task automatic check_send(input int id, input txn_t dbid, input dat_be_e be_sel, input qos_t qos);
    dat_send_t seen;
    int waited;
    waited = 0;
    while (send_log.size() == 0) begin
      step();
      if (++waited > 10) $fatal(1, "%s: no data send for ID %0d", phase, id);
    end
    seen = send_log.pop_front();
    if (seen.id != id_t'(id) || seen.tgt_id != SN || seen.txn_id != dbid ||
        seen.opcode != DAT_NON_COPY_BACK_WR_DATA || seen.be_sel != be_sel ||
        seen.zero_data || seen.qos != qos) begin
      $fatal(1, "%s: data send for ID %0d wrong: %p", phase, id, seen);
    end
    passed++;
  endtask

  task automatic check_quiet();
    step(4);
    expect_true(
        done_log.size() == 0 && err_log.size() == 0 && send_log.size() == 0 &&
                txreq_log.size() == 0,
        "no stray done, error, send or TXREQ");
  endtask

  initial begin
    mem_req_t request;
    passed = 0;
    cycle = 0;
    phase = "reset";
    debt_before = '0;
    debt_seen = '0;
    for (int p = 0; p < NUM_PART; p++) min_rate_before[p] = '0;
    rst_n = 1'b0;
    trk_req_valid = 1'b0;
    trk_req = '0;
    binv_req_valid = 1'b0;
    binv_req = '0;
    txreq_ready = 1'b1;
    rxrsp_valid = 1'b0;
    rxrsp = '0;
    rxdat_valid = 1'b0;
    rxdat = '0;
    send_ready = 1'b1;
    sent_valid = 1'b0;
    sent = '0;
    retire_valid = 1'b0;
    retire = '0;
    found_valid = 1'b0;
    found = '0;
    waiter_part = '0;
    waiter_top = '0;
    cfg = '0;
    cfg.mem_slots = 7'd8;
    for (int p = 0; p < NUM_PART; p++) begin
      cfg.bucket_max_rate[p] = 16'hffff;
      cfg.bucket_min_depth[p] = 8'hff;
      cfg.bucket_max_depth[p] = 8'hff;
    end
    for (int id = 0; id < NUM_ID; id++) txreq_first[id] = -1;
    step(4);
    rst_n <= 1'b1;
    step(2);

    phase   = "dmt_read";
    request = make_req(5, MEM_READ_DMT, 46'h1234_5678_9ab);
    push(1'b0, request);
    check_txreq(request);
    check_latency(5);
    expect_true(expect_mem == '0, "no read data expected for a DMT read");
    check_no_done(10);
    retire_id(5);
    check_quiet();

    phase   = "home_read";
    request = make_req(9, MEM_READ_HOME, 46'h2_0000_0040);
    push(1'b1, request);
    check_txreq(request);
    check_latency(9);
    step();
    expect_true(expect_mem[9] && $countones(expect_mem) == 1, "read data expected on ID 9");
    read_beat(9, 1, RESPERR_OK);
    check_no_done(4);
    expect_true(expect_mem[9], "read data still expected after one beat");
    read_beat(9, 0, RESPERR_OK);
    check_done(9, MEM_READ_HOME, 1'b0, 4);
    expect_true(expect_mem == '0, "read data no longer expected");
    check_quiet();

    phase   = "home_read_error";
    request = make_req(11, MEM_READ_HOME, 46'h3_0000_0080);
    push(1'b0, request);
    check_txreq(request);
    read_beat(11, 0, RESPERR_DERR);
    read_beat(11, 1, RESPERR_OK);
    check_done(11, MEM_READ_HOME, 1'b1, 4);
    check_err(ERR_MEM_READ, 11, 4, 1'b1, want_txreq(request).addr);
    check_quiet();

    // Read data from a node other than the subordinate is no beat of the read
    // and carries no error into it. The data buffer logs it, so we log nothing.
    phase   = "home_read_wrong_source";
    request = make_req(12, MEM_READ_HOME, 46'h3_0000_00c0);
    push(1'b0, request);
    check_txreq(request);
    read_beat(12, 0, RESPERR_DERR, 8'h61);
    read_beat(12, 1, RESPERR_OK);
    check_no_done(4);
    expect_true(expect_mem[12], "read data still expected after a stray beat");
    read_beat(12, 0, RESPERR_OK);
    check_done(12, MEM_READ_HOME, 1'b0, 4);
    check_quiet();

    phase   = "write_ptl_comp_first";
    request = make_req(20, MEM_WRITE_PTL, 46'h4_0000_0100);
    push(1'b0, request);
    check_txreq(request);
    step(3);
    expect_true(send_log.size() == 0 && !send_valid, "no data before DBIDResp");
    subordinate_rsp(RSP_DBID_RESP, 20, SN, 12'h345, RESPERR_OK);
    check_send(20, 12'h345, DAT_BE_NO_MEMORY, request.qos);
    subordinate_rsp(RSP_COMP, 20, SN, 12'h000, RESPERR_OK);
    check_no_done(6);
    data_sent(20, DB_CLIENT_TRACKER);
    check_no_done(4);
    data_sent(20, DB_CLIENT_MEMPORT);
    check_done(20, MEM_WRITE_PTL, 1'b0, 4);
    check_quiet();

    phase   = "write_full_data_first_comp_error";
    request = make_req(21, MEM_WRITE_FULL, 46'h5_0000_0140);
    push(1'b1, request);
    check_txreq(request);
    send_ready <= 1'b0;
    subordinate_rsp(RSP_DBID_RESP, 21, SN, 12'h0a1, RESPERR_OK);
    step(3);
    expect_true(send_valid && send.txn_id == 12'h0a1 && send.be_sel == DAT_BE_ALL,
                "held full-line send");
    send_ready <= 1'b1;
    check_send(21, 12'h0a1, DAT_BE_ALL, request.qos);
    data_sent(21, DB_CLIENT_MEMPORT);
    check_no_done(6);
    subordinate_rsp(RSP_COMP, 21, SN, 12'h000, RESPERR_NDERR);
    check_done(21, MEM_WRITE_FULL, 1'b1, 4);
    check_err(ERR_MEM_WRITE, 21, 4, 1'b1, want_txreq(request).addr);
    check_quiet();

    phase = "unexpected_responses";
    subordinate_rsp(RSP_COMP, 70, SN, 12'h000, RESPERR_OK);
    check_err(ERR_UNEXPECTED_RSP, 70, 4);
    request = make_req(22, MEM_WRITE_FULL, 46'h6_0000_0180);
    push(1'b0, request);
    check_txreq(request);
    subordinate_rsp(RSP_DBID_RESP, 22, 8'h61, 12'h077, RESPERR_OK);
    check_err(ERR_UNEXPECTED_RSP, 22, 4);
    expect_true(send_log.size() == 0, "no send on a DBIDResp from another node");
    subordinate_rsp(RSP_DBID_RESP, 22, SN, 12'h078, RESPERR_OK);
    check_send(22, 12'h078, DAT_BE_ALL, request.qos);
    subordinate_rsp(RSP_DBID_RESP, 22, SN, 12'h079, RESPERR_OK);
    check_err(ERR_UNEXPECTED_RSP, 22, 4);
    subordinate_rsp(RSP_COMP, 22, SN, 12'h000, RESPERR_OK);
    data_sent(22, DB_CLIENT_MEMPORT);
    check_done(22, MEM_WRITE_FULL, 1'b0, 4);
    check_quiet();

    phase = "slot_limit_oldest_first";
    cfg.mem_slots <= 7'd2;
    step();
    begin
      mem_req_t queued[5];
      queued[0] = make_req(50, MEM_READ_DMT, 46'h10);
      queued[1] = make_req(3, MEM_READ_DMT, 46'h11);
      queued[2] = make_req(77, MEM_READ_DMT, 46'h12);
      queued[3] = make_req(10, MEM_READ_HOME, 46'h13);
      queued[4] = make_req(60, MEM_WRITE_FULL, 46'h14);
      queued[4].qos = 4'h8;
      push(1'b0, queued[0]);
      push(1'b1, queued[1]);
      push(1'b0, queued[2]);
      push(1'b1, queued[3]);
      push(1'b0, queued[4]);
      check_txreq(queued[0]);
      check_txreq(queued[1]);
      step(10);
      expect_true(txreq_log.size() == 0 && !txreq_valid, "nothing issued past two slots");
      retire_id(50);
      check_txreq(queued[2]);
      step(5);
      expect_true(txreq_log.size() == 0, "still two slots in use");
      retire_id(3);
      check_txreq(queued[3]);
      read_beat(10, 0, RESPERR_OK);
      read_beat(10, 1, RESPERR_OK);
      check_done(10, MEM_READ_HOME, 1'b0, 4);
      check_txreq(queued[4]);
      retire_id(77);
      subordinate_rsp(RSP_DBID_RESP, 60, SN, 12'h001, RESPERR_OK);
      check_send(60, 12'h001, DAT_BE_ALL, queued[4].qos);
      data_sent(60, DB_CLIENT_MEMPORT);
      subordinate_rsp(RSP_COMP, 60, SN, 12'h000, RESPERR_OK);
      check_done(60, MEM_WRITE_FULL, 1'b0, 4);
    end
    check_quiet();

    phase = "slot_released_by_comp";
    cfg.mem_slots <= 7'd1;
    begin
      mem_req_t first;
      mem_req_t second;
      first  = make_req(40, MEM_WRITE_FULL, 46'h20);
      second = make_req(41, MEM_READ_DMT, 46'h21);
      push(1'b0, first);
      push(1'b0, second);
      check_txreq(first);
      subordinate_rsp(RSP_DBID_RESP, 40, SN, 12'h002, RESPERR_OK);
      check_send(40, 12'h002, DAT_BE_ALL, first.qos);
      step(4);
      expect_true(txreq_log.size() == 0, "DBIDResp frees no slot");
      subordinate_rsp(RSP_COMP, 40, SN, 12'h000, RESPERR_OK);
      check_txreq(second);
      data_sent(40, DB_CLIENT_MEMPORT);
      check_done(40, MEM_WRITE_FULL, 1'b0, 4);
      retire_id(41);
    end
    check_quiet();

    // A slot frees while a read waits, and a new read arrives in the next cycle
    phase = "waiting_read_before_new";
    cfg.mem_slots <= 7'd1;
    begin
      mem_req_t first;
      mem_req_t waiting;
      mem_req_t late;
      first = make_req(42, MEM_READ_DMT, 46'h40);
      waiting = make_req(43, MEM_READ_DMT, 46'h41);
      late = make_req(44, MEM_READ_HOME, 46'h42);
      push(1'b0, first);
      push(1'b0, waiting);
      check_txreq(first);
      step(3);
      expect_true(txreq_log.size() == 0 && !txreq_valid, "second read waits for the slot");
      fork
        retire_id(42);
        begin
          step();
          push(1'b0, late);
        end
      join
      check_txreq(waiting);
      step(3);
      expect_true(txreq_log.size() == 0 && !txreq_valid, "new read waits behind the older one");
      retire_id(43);
      check_txreq(late);
      read_beat(44, 0, RESPERR_OK);
      read_beat(44, 1, RESPERR_OK);
      check_done(44, MEM_READ_HOME, 1'b0, 4);
    end
    check_quiet();

    phase = "both_ports_and_backpressure";
    cfg.mem_slots <= 7'd8;
    txreq_ready   <= 1'b0;
    begin
      mem_req_t from_tracker;
      mem_req_t from_binv;
      from_tracker = make_req(30, MEM_READ_DMT, 46'h30);
      from_binv = make_req(90, MEM_WRITE_FULL, 46'h31);
      trk_req_valid <= 1'b1;
      trk_req <= from_tracker;
      binv_req_valid <= 1'b1;
      binv_req <= from_binv;
      step();
      expect_true(trk_req_ready != binv_req_ready, "one request taken per cycle");
      if (trk_req_ready) trk_req_valid <= 1'b0;
      else binv_req_valid <= 1'b0;
      step();
      expect_true(trk_req_ready || binv_req_ready, "the other request taken next");
      trk_req_valid  <= 1'b0;
      binv_req_valid <= 1'b0;
      step(6);
      expect_true(txreq_valid && txreq_log.size() == 0, "TXREQ held while not ready");
      txreq_ready <= 1'b1;
      if (accept_cycle[30] < accept_cycle[90]) begin
        check_txreq(from_tracker);
        check_txreq(from_binv);
      end else begin
        check_txreq(from_binv);
        check_txreq(from_tracker);
      end
      retire_id(30);
      subordinate_rsp(RSP_DBID_RESP, 90, SN, 12'h003, RESPERR_OK);
      check_send(90, 12'h003, DAT_BE_ALL, from_binv.qos);
      subordinate_rsp(RSP_COMP, 90, SN, 12'h000, RESPERR_OK);
      data_sent(90, DB_CLIENT_MEMPORT);
      check_done(90, MEM_WRITE_FULL, 1'b0, 4);
    end
    check_quiet();

    // Responses on the sink DBID are dropped without a log entry
    phase = "sink_dbid_dropped";
    subordinate_rsp(RSP_COMP, 12'hfff, SN, 12'h000, RESPERR_OK);
    subordinate_rsp(RSP_DBID_RESP, 12'hfff, SN, 12'h004, RESPERR_OK);
    subordinate_rsp(RSP_COMP, 12'hfff, SN, 12'h000, RESPERR_NDERR);
    check_quiet();

    // Partitions with minimum tokens go ahead of older requests of others
    phase = "regulator_minimum_first";
    cfg.mem_slots <= 7'd1;
    cfg.bucket_min_rate[1] <= 16'hffff;
    step(4);
    begin
      mem_req_t blocker;
      mem_req_t older;
      mem_req_t newer;
      blocker = make_req(64, MEM_READ_DMT, 46'h50);
      older = make_req(66, MEM_READ_DMT, 46'h51);
      newer = make_req(81, MEM_READ_DMT, 46'h52);
      older.qos = 4'h4;
      newer.qos = 4'h4;
      push(1'b0, blocker);
      push(1'b0, older);
      push(1'b0, newer);
      check_txreq(blocker);
      step(4);
      retire_id(64);
      check_txreq(newer);
      retire_id(81);
      check_txreq(older);
      retire_id(66);
    end
    cfg.bucket_min_rate[1] <= 16'h0000;
    check_quiet();

    // Class 3 goes first within a group
    phase = "regulator_top_class_first";
    begin
      mem_req_t blocker;
      mem_req_t low;
      mem_req_t top;
      blocker = make_req(64, MEM_READ_DMT, 46'h53);
      low = make_req(67, MEM_READ_DMT, 46'h54);
      top = make_req(68, MEM_READ_DMT, 46'h55);
      low.qos = 4'h4;
      top.qos = 4'hd;
      push(1'b0, blocker);
      push(1'b0, low);
      push(1'b0, top);
      check_txreq(blocker);
      step(4);
      retire_id(64);
      check_txreq(top);
      retire_id(68);
      check_txreq(low);
      retire_id(67);
    end
    check_quiet();

    // A partition out of tokens waits for its refill: rate 1/16 line, depth 2
    phase = "regulator_token_wait";
    cfg.mem_slots <= 7'd8;
    cfg.bucket_max_rate[5] <= 16'h1000;
    cfg.bucket_max_depth[5] <= 8'd2;
    step(4);
    begin
      mem_req_t paced[4];
      longint issued[4];
      paced[0] = make_req(69, MEM_READ_DMT, 46'h60);
      paced[1] = make_req(85, MEM_READ_DMT, 46'h61);
      paced[2] = make_req(53, MEM_READ_DMT, 46'h62);
      paced[3] = make_req(21, MEM_READ_DMT, 46'h63);
      // A gap after each push, because back-to-back pushes on one port would
      // schedule two updates of the valid in one time step.
      for (int index = 0; index < 4; index++) begin
        push(1'b0, paced[index]);
        step();
      end
      for (int index = 0; index < 4; index++) begin
        int waited;
        waited = 0;
        while (txreq_log.size() == 0) begin
          step();
          if (++waited > 40) $fatal(1, "%s: request %0d never issued", phase, index);
        end
        issued[index] = txreq_log[0].cycle;
        check_txreq(paced[index]);
      end
      expect_true(issued[1] - issued[0] <= 3, "the two tokens of the depth spent at once");
      expect_true(issued[2] - issued[1] >= 16 && issued[2] - issued[1] <= 20,
                  $sformatf("third request one refill later (%0d cycles)", issued[2] - issued[1]));
      expect_true(issued[3] - issued[2] >= 16 && issued[3] - issued[2] <= 20,
                  $sformatf("fourth request one refill later (%0d cycles)", issued[3] - issued[2]));

      // Back-invalidation writes and heads a back-invalidation waits on skip the buckets
      phase = "regulator_bypass";
      request = make_req(91, MEM_WRITE_FULL, 46'h64);
      request.part_id = 4'd5;
      request.bypass_tokens = 1'b1;
      push(1'b1, request);
      check_txreq(request);
      debt_seen = '0;
      found_valid <= 1'b1;
      found.slot <= 3'd2;
      found.hit <= 1'b1;
      found.id <= id_t'(37);
      step();
      found_valid <= 1'b0;
      request = make_req(37, MEM_READ_HOME, 46'h65);
      push(1'b0, request);
      check_txreq(request);
      read_beat(37, 0, RESPERR_OK);
      read_beat(37, 1, RESPERR_OK);
      check_done(37, MEM_READ_HOME, 1'b0, 4);
      request = make_req(5, MEM_READ_DMT, 46'h66);
      push(1'b0, request);
      step(10);
      expect_true(txreq_log.size() == 0, "partition 5 in debt waits");
      expect_true(debt_seen == NUM_PART'(1 << 5), "partition 5 alone reported in debt");
      expect_true(debt_rise[5] - issue_cycle[37] == 3,
                  $sformatf("debt reported in the third cycle after the issue (%0d)",
                            debt_rise[5] - issue_cycle[37]));
      retire_id(37);
      cfg.bucket_max_rate[5] <= 16'hffff;
      cfg.bucket_max_depth[5] <= 8'hff;
      check_txreq(request);
      expect_true(debt == '0, "debt repaid once the refill lifts a bucket to zero");
      subordinate_rsp(RSP_DBID_RESP, 91, SN, 12'h005, RESPERR_OK);
      check_send(91, 12'h005, DAT_BE_ALL, make_req(91, MEM_WRITE_FULL, 46'h64).qos);
      data_sent(91, DB_CLIENT_MEMPORT);
      subordinate_rsp(RSP_COMP, 91, SN, 12'h000, RESPERR_OK);
      check_done(91, MEM_WRITE_FULL, 1'b0, 4);
      for (int index = 0; index < 4; index++) retire_id(paced[index].id);
      retire_id(5);
    end
    check_quiet();

    // A write error and a read error in one cycle are both logged
    phase = "errors_same_cycle";
    cfg.mem_slots <= 7'd8;
    begin
      mem_req_t write_request;
      mem_req_t read_request;
      write_request = make_req(24, MEM_WRITE_FULL, 46'h70);
      read_request = make_req(25, MEM_READ_HOME, 46'h71);
      push(1'b0, write_request);
      check_txreq(write_request);
      push(1'b1, read_request);
      check_txreq(read_request);
      subordinate_rsp(RSP_DBID_RESP, 24, SN, 12'h006, RESPERR_OK);
      check_send(24, 12'h006, DAT_BE_ALL, write_request.qos);
      data_sent(24, DB_CLIENT_MEMPORT);
      read_beat(25, 0, RESPERR_OK);
      fork
        subordinate_rsp(RSP_COMP, 24, SN, 12'h000, RESPERR_NDERR);
        read_beat(25, 1, RESPERR_DERR);
      join
      check_err(ERR_MEM_WRITE, 24, 4, 1'b1, want_txreq(write_request).addr);
      check_err(ERR_MEM_READ, 25, 4, 1'b1, want_txreq(read_request).addr);
      repeat (2) begin
        mem_done_t seen;
        int waited;
        waited = 0;
        while (done_log.size() == 0) begin
          step();
          if (++waited > 6) $fatal(1, "%s: missing done", phase);
        end
        seen = done_log.pop_front();
        expect_true(seen.err && (seen.id == id_t'(24) || seen.id == id_t'(25)), "done with error");
      end
    end
    check_quiet();

    // A read error meets the held read error of the cycle before, and both
    // must reach the register file for its overflow rule to hold.
    phase = "errors_same_kind";
    begin
      mem_req_t write_request;
      mem_req_t first_read;
      mem_req_t second_read;
      write_request = make_req(26, MEM_WRITE_FULL, 46'h72);
      first_read = make_req(27, MEM_READ_HOME, 46'h73);
      second_read = make_req(28, MEM_READ_HOME, 46'h74);
      push(1'b0, write_request);
      check_txreq(write_request);
      push(1'b1, first_read);
      check_txreq(first_read);
      push(1'b0, second_read);
      check_txreq(second_read);
      subordinate_rsp(RSP_DBID_RESP, 26, SN, 12'h007, RESPERR_OK);
      check_send(26, 12'h007, DAT_BE_ALL, write_request.qos);
      data_sent(26, DB_CLIENT_MEMPORT);
      read_beat(27, 0, RESPERR_OK);
      read_beat(28, 0, RESPERR_OK);
      fork
        subordinate_rsp(RSP_COMP, 26, SN, 12'h000, RESPERR_NDERR);
        begin
          read_beat(27, 1, RESPERR_DERR);
          read_beat(28, 1, RESPERR_DERR);
        end
      join
      check_err(ERR_MEM_WRITE, 26, 4, 1'b1, want_txreq(write_request).addr);
      check_err(ERR_MEM_READ, 27, 4, 1'b1, want_txreq(first_read).addr);
      check_err(ERR_MEM_READ, 28, 4, 1'b1, want_txreq(second_read).addr);
      repeat (3) begin
        mem_done_t seen;
        int waited;
        waited = 0;
        while (done_log.size() == 0) begin
          step();
          if (++waited > 6) $fatal(1, "%s: missing done", phase);
        end
        seen = done_log.pop_front();
        expect_true(seen.err && (seen.id inside {id_t'(26), id_t'(27), id_t'(28)}), "done with error");
      end
    end
    check_quiet();

    // A partition with many minimum tokens sends on consecutive cycles
    phase = "regulator_back_to_back";
    cfg.mem_slots <= 7'd8;
    cfg.bucket_min_rate[6] <= 16'hffff;
    step(4);
    txreq_ready <= 1'b0;
    begin
      mem_req_t burst[4];
      longint issued[4];
      for (int index = 0; index < 4; index++) begin
        burst[index] = make_req(6 + 16 * index, MEM_READ_DMT, 46'h80 + index);
        burst[index].qos = 4'h4;
        push(1'b0, burst[index]);
        step();
      end
      step(2);
      txreq_ready <= 1'b1;
      for (int index = 0; index < 4; index++) begin
        int waited;
        waited = 0;
        while (txreq_log.size() == 0) begin
          step();
          if (++waited > 20) $fatal(1, "%s: request %0d never issued", phase, index);
        end
        issued[index] = txreq_log[0].cycle;
        check_txreq(burst[index]);
      end
      for (int index = 1; index < 4; index++) begin
        expect_true(issued[index] - issued[index-1] == 1,
                    $sformatf("request %0d one cycle after the previous (%0d)", index,
                              issued[index] - issued[index-1]));
      end
      for (int index = 0; index < 4; index++) retire_id(burst[index].id);
      step();
      expect_true(dut.dmt_slot_r == '0, "retires on consecutive cycles all taken");
    end
    cfg.bucket_min_rate[6] <= 16'h0000;
    check_quiet();

    // A request sent on a waiter's tokens is charged to that waiter. Partition
    // 5 has no tokens and partition 2 has two maximum tokens and no refill, so
    // two of three marked requests leave and partition 2 then has none left
    // for its own request. No partition goes into debt.
    phase = "regulator_lent_charge";
    cfg.mem_slots <= 7'd8;

    expect_true(dut.u_sched.slots_used_r == '0, "every memory slot free");
    cfg.bucket_min_depth[5] <= 8'd0;
    cfg.bucket_max_depth[5] <= 8'd0;
    cfg.bucket_min_depth[2] <= 8'd0;
    cfg.bucket_max_rate[2] <= 16'h0000;
    cfg.bucket_max_depth[2] <= 8'd2;
    step(4);
    begin
      mem_req_t marked[3];
      mem_req_t own;
      debt_seen = '0;
      for (int index = 0; index < 3; index++) begin
        marked[index] = make_req(5 + 32 * index, MEM_READ_DMT, 46'h90 + index);
        waiter_part[5+32*index] <= NUM_PART'(1 << 2);
      end
      own = make_req(18, MEM_READ_DMT, 46'h93);
      step();
      for (int index = 0; index < 3; index++) begin
        push(1'b0, marked[index]);
        step();
      end
      check_txreq(marked[0]);
      check_txreq(marked[1]);
      step(10);
      expect_true(txreq_log.size() == 0, "third marked request waits once the lender is out of tokens");
      push(1'b0, own);
      step(10);
      expect_true(txreq_log.size() == 0, "the lender's own request waits, its tokens were spent");
      expect_true(debt_seen == '0, "no partition in debt after lent sends");
      cfg.bucket_max_rate[2] <= 16'hffff;
      cfg.bucket_max_depth[2] <= 8'hff;
      check_txreq(marked[2]);
      check_txreq(own);
      for (int index = 0; index < 3; index++) begin
        waiter_part[5+32*index] <= '0;
        retire_id(marked[index].id);
        step();
      end
      retire_id(own.id);
    end
    cfg.bucket_min_depth[5] <= 8'hff;
    cfg.bucket_max_depth[5] <= 8'hff;
    cfg.bucket_min_depth[2] <= 8'hff;
    check_quiet();

    // A class 3 level is lent only by a partition with both the class 3 waiter
    // and the token. Request 7 has a class 3 waiter of partition 3, which has
    // no tokens, and a class 0 waiter of partition 4, which has one minimum
    // token. It therefore waits at the class 0 minimum level behind the older
    // request 8, and its send spends the token of partition 4.
    phase = "regulator_lent_class";
    cfg.mem_slots <= 7'd1;
    cfg.bucket_min_depth[7] <= 8'd0;
    cfg.bucket_max_depth[7] <= 8'd0;
    cfg.bucket_min_depth[3] <= 8'd0;
    cfg.bucket_max_depth[3] <= 8'd0;
    cfg.bucket_min_rate[8] <= 16'hffff;
    cfg.bucket_min_rate[4] <= 16'hffff;
    cfg.bucket_min_depth[4] <= 8'd1;
    cfg.bucket_max_depth[4] <= 8'd0;
    step(4);
    cfg.bucket_min_rate[4] <= 16'h0000;
    step(2);
    begin
      mem_req_t blocker;
      mem_req_t older;
      mem_req_t marked;
      mem_req_t lender;
      blocker = make_req(64, MEM_READ_DMT, 46'ha0);
      older = make_req(8, MEM_READ_DMT, 46'ha1);
      marked = make_req(7, MEM_READ_DMT, 46'ha2);
      lender = make_req(52, MEM_READ_DMT, 46'ha3);
      older.qos = 4'h0;
      marked.qos = 4'h0;
      lender.qos = 4'h0;
      waiter_part[7] <= NUM_PART'((1 << 3) | (1 << 4));
      waiter_top[7] <= NUM_PART'(1 << 3);
      push(1'b0, blocker);
      check_txreq(blocker);
      push(1'b0, older);
      step();
      push(1'b0, marked);
      step(4);
      retire_id(64);
      check_txreq(older);
      retire_id(8);
      check_txreq(marked);
      push(1'b0, lender);
      retire_id(7);
      step(10);
      expect_true(txreq_log.size() == 0, "partition 4 spent its token on the request it waits behind");
      cfg.bucket_max_depth[4] <= 8'hff;
      check_txreq(lender);
      retire_id(52);
      waiter_part[7] <= '0;
      waiter_top[7] <= '0;
    end
    cfg.mem_slots <= 7'd8;
    cfg.bucket_min_depth[7] <= 8'hff;
    cfg.bucket_max_depth[7] <= 8'hff;
    cfg.bucket_min_depth[3] <= 8'hff;
    cfg.bucket_max_depth[3] <= 8'hff;
    cfg.bucket_min_rate[8] <= 16'h0000;
    cfg.bucket_min_depth[4] <= 8'hff;
    check_quiet();

    // The limit at its reset value lets every ID out, and one less holds the
    // last. The count needs a bit above the ID width when NUM_ID is a power of
    // two, so this case is also run at 128 IDs.
    phase = "slot_limit_every_id";
    cfg.mem_slots <= MEM_SLOTS_W'(NUM_ID - 1);
    step();
    begin
      mem_req_t every[NUM_ID];
      for (int id = 0; id < NUM_ID; id++) begin
        every[id] = make_req(id, MEM_READ_DMT, 46'h1000 + line_t'(id));
        push(id >= NUM_REQ_ID, every[id]);
        step();
      end
      for (int id = 0; id < NUM_ID - 1; id++) check_txreq(every[id]);
      step(10);
      expect_true(txreq_log.size() == 0 && !txreq_valid, "the last ID waits at one slot less");
      cfg.mem_slots <= MEM_SLOTS_W'(NUM_ID);
      check_txreq(every[NUM_ID-1]);
      expect_true(32'(dut.u_sched.slots_used_r) == NUM_ID, "every ID holds a slot");
      for (int id = 0; id < NUM_ID; id++) retire_id(id);
      step();
      expect_true(dut.u_sched.slots_used_r == '0, "every slot free after the retires");
    end
    cfg.mem_slots <= 7'd8;
    check_quiet();

    // Cycles of a debt. Partition DEBTOR's minimum bucket is brought to exactly zero and then
    // given no refill, and its maximum bucket holds one line with a refill of 2^-16 line per
    // cycle. Two heads that back-invalidation waits on are sent from level 1. The first leaves the
    // maximum bucket at zero, so no debt. The second takes both buckets below zero, and the debt
    // must show from the third cycle after its issue. A minimum refill of 1/4 line per cycle,
    // first seen in cycle C, brings the minimum bucket from -2 lines to zero in cycle R = C + 8,
    // and the debt must end in cycle R + 1. Both cycles are those of the Bandwidth regulation
    // section, read at the debt output that admission takes in the same cycle.
    phase = "regulator_debt_cycles";
    begin
      localparam int DEBTOR = 12;
      localparam int REFILL = 16'h4000;
      localparam int LINES_OWED = 2;
      mem_req_t heads[2];
      longint issued[2];
      longint repaid;
      cfg.mem_slots <= 7'd8;
      cfg.bucket_min_rate[DEBTOR] <= 16'hffff;
      cfg.bucket_min_depth[DEBTOR] <= 8'd0;
      cfg.bucket_max_rate[DEBTOR] <= 16'h0001;
      cfg.bucket_max_depth[DEBTOR] <= 8'd1;
      step(400);
      cfg.bucket_min_rate[DEBTOR] <= 16'h0000;
      step(4);
      debt_seen = '0;
      for (int index = 0; index < 2; index++) begin
        heads[index] = make_req(DEBTOR + 16 * (index + 1), MEM_READ_DMT, 46'hb0 + index);
        found_valid <= 1'b1;
        found.slot <= 3'(3 + index);
        found.hit <= 1'b1;
        found.id <= heads[index].id;
        step();
        found_valid <= 1'b0;
        push(1'b0, heads[index]);
        check_txreq(heads[index]);
        issued[index] = issue_cycle[heads[index].id];
        step(12);
        if (index == 0) expect_true(debt_seen == '0, "no debt while the maximum bucket is at zero");
      end
      expect_true(debt_seen == NUM_PART'(1 << DEBTOR), "the debtor alone reported in debt");
      expect_true(debt_rise[DEBTOR] - issued[1] == 3,
                  $sformatf("debt from the third cycle after the issue that causes it (%0d)",
                            debt_rise[DEBTOR] - issued[1]));
      step(20);
      expect_true(debt[DEBTOR], "debt held while neither bucket refills");
      cfg.bucket_min_rate[DEBTOR] <= 16'(REFILL);
      step(2);
      repaid = min_rate_set[DEBTOR] + LINES_OWED * 32'h10000 / REFILL;
      while (debt[DEBTOR] && cycle < repaid + 20) step();
      step();
      expect_true(debt == '0, "debt repaid once the refill lifts the minimum bucket to zero");
      expect_true(debt_fall[DEBTOR] == repaid + 1,
                  $sformatf("debt ends in the cycle after the bucket reaches zero (refill from cycle %0d, zero in cycle %0d, debt ended in cycle %0d)",
                            min_rate_set[DEBTOR], repaid, debt_fall[DEBTOR]));
      $display("regulator_debt_cycles: issue in cycle %0d, debt from cycle %0d, refill from cycle %0d, bucket at zero in cycle %0d, debt ended in cycle %0d",
               issued[1], debt_rise[DEBTOR], min_rate_set[DEBTOR], repaid, debt_fall[DEBTOR]);
      for (int index = 0; index < 2; index++) retire_id(heads[index].id);
      cfg.bucket_min_rate[DEBTOR] <= 16'h0000;
      cfg.bucket_min_depth[DEBTOR] <= 8'hff;
      cfg.bucket_max_rate[DEBTOR] <= 16'hffff;
      cfg.bucket_max_depth[DEBTOR] <= 8'hff;
    end
    check_quiet();

    $display("tb_memport: %0d passed, 0 failed", passed);
    $finish;
  end

endmodule

// Snoop engine directed testbench
//
// Each case sends jobs by hand, checks every snoop flit that leaves, answers
// as the requesters would and checks the summary against values written out
// from the response rules.
module tb_snoop;
  import ahn_pkg::*;

  localparam longint WATCHDOG_CYCLES = 20000;
  localparam node_t HOME = 8'h50;
  localparam node_t RN_BASE = 8'h20;

  typedef struct packed {
    longint    cycle;
    snp_flit_t flit;
  } snoop_event_t;

  logic       clk;
  logic       rst_n;
  logic       trk_job_valid;
  snp_job_t   trk_job;
  logic       trk_job_ready;
  logic       binv_job_valid;
  snp_job_t   binv_job;
  logic       binv_job_ready;
  logic       done_valid;
  snp_done_t  done;
  logic       snp_valid;
  snp_flit_t  snp;
  logic       snp_ready;
  logic       rxrsp_valid;
  rsp_flit_t  rxrsp;
  logic       rxdat_valid;
  dat_flit_t  rxdat;
  id_mask_t   expect_snp;
  logic       beat_counted;
  err_event_t err;

  ahn_snoop dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_home_nid       (HOME),
      .i_rn_base        (RN_BASE),
      .i_trk_job_valid  (trk_job_valid),
      .i_trk_job        (trk_job),
      .o_trk_job_ready  (trk_job_ready),
      .i_binv_job_valid (binv_job_valid),
      .i_binv_job       (binv_job),
      .o_binv_job_ready (binv_job_ready),
      .o_done_valid     (done_valid),
      .o_done           (done),
      .o_snp_valid      (snp_valid),
      .o_snp            (snp),
      .i_snp_ready      (snp_ready),
      .i_rxrsp_valid    (rxrsp_valid),
      .i_rxrsp          (rxrsp),
      .i_rxdat_valid    (rxdat_valid),
      .i_rxdat          (rxdat),
      .o_expect_snp_data(expect_snp),
      .o_snp_beat_counted(beat_counted),
      .o_err            (err)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  longint       cycle;
  int unsigned  passed;
  string        phase;
  snoop_event_t snoop_log         [$];
  snp_done_t    done_log          [$];
  err_event_t   err_log           [$];
  longint       beat_cycles       [$];
  longint       counted_cycles    [$];

  // Monitor
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "%s: watchdog", phase);
    if (rst_n) begin
      if (snp_valid && snp_ready) snoop_log.push_back('{cycle: cycle, flit: snp});
      if (done_valid) done_log.push_back(done);
      if (rxdat_valid) beat_cycles.push_back(cycle);
      if (beat_counted) counted_cycles.push_back(cycle);
      if (err.valid) err_log.push_back(err);
    end
  end

  task automatic step(input int count = 1);
    repeat (count) @(posedge clk);
  endtask

  function automatic snp_job_t make_job(input int id, input snp_op_e opcode,
                                        input rn_mask_t targets);
    snp_job_t job;
    job = '0;
    job.id = id_t'(id);
    job.line = line_t'(46'h1_0000_0000 + id * 46'h40);
    job.opcode = opcode;
    job.targets = targets;
    job.qos = qos_t'(id % 16);
    job.ret_to_src = id[0];
    job.do_not_go_to_sd = id[1];
    return job;
  endfunction

  task automatic send_job(input bit binv, input snp_job_t job);
    if (binv) begin
      binv_job_valid <= 1'b1;
      binv_job <= job;
      do @(posedge clk); while (!binv_job_ready);
      binv_job_valid <= 1'b0;
    end else begin
      trk_job_valid <= 1'b1;
      trk_job <= job;
      do @(posedge clk); while (!trk_job_ready);
      trk_job_valid <= 1'b0;
    end
  endtask

  task automatic snoop_rsp(input int id, input int rn, input rsp_op_e opcode, input resp_e resp,
                           input resp_e fwd_state, input resperr_e resp_err,
                           input bit data_pull = 1'b0);
    rxrsp_valid <= 1'b1;
    rxrsp <= '0;
    rxrsp.data_pull <= data_pull;
    rxrsp.opcode <= opcode;
    rxrsp.txn_id <= txn_t'(id);
    rxrsp.src_id <= RN_BASE + node_t'(rn);
    rxrsp.tgt_id <= HOME;
    rxrsp.resp <= resp;
    rxrsp.fwd_state <= fwd_state;
    rxrsp.resp_err <= resp_err;
    step();
    rxrsp_valid <= 1'b0;
  endtask

  task automatic snoop_beat(input int id, input int rn, input dat_op_e opcode, input resp_e resp,
                            input int beat, input be_t be, input resperr_e resp_err);
    rxdat_valid <= 1'b1;
    rxdat <= '0;
    rxdat.opcode <= opcode;
    rxdat.txn_id <= txn_t'(id);
    rxdat.src_id <= RN_BASE + node_t'(rn);
    rxdat.tgt_id <= HOME;
    rxdat.resp <= resp;
    rxdat.fwd_state <= RESP_SC;
    rxdat.resp_err <= resp_err;
    rxdat.data_id <= dataid_t'(beat);
    rxdat.be <= be;
    step();
    rxdat_valid <= 1'b0;
  endtask

  task automatic expect_true(input bit condition, input string what);
    if (!condition) $fatal(1, "%s: expected %s", phase, what);
    passed++;
  endtask

  // Expected snoop flit to one requester
  function automatic snp_flit_t want_snoop(input snp_job_t job, input int rn, input bit forward,
                                           input bit stash = 1'b0);
    snp_flit_t flit;
    flit = '0;
    flit.qos = job.qos;
    flit.tgt_id = RN_BASE + node_t'(rn);
    flit.src_id = HOME;
    flit.txn_id = txn_t'(job.id);
    flit.addr = job.line;
    flit.do_not_go_to_sd = job.do_not_go_to_sd;
    flit.ret_to_src = job.ret_to_src;
    if (forward) begin
      flit.opcode = job.fwd_opcode;
      flit.fwd_nid = job.fwd_nid;
      flit.fwd_txn_id = job.fwd_txn_id;
    end else if (stash) begin
      flit.opcode = job.stash_opcode;
    end else begin
      flit.opcode = job.opcode;
    end
    return flit;
  endfunction

  task automatic check_snoop(input snp_job_t job, input int rn, input bit forward,
                             output longint seen_cycle, input bit stash = 1'b0);
    snoop_event_t seen;
    snp_flit_t want;
    int waited;
    waited = 0;
    while (snoop_log.size() == 0) begin
      step();
      if (++waited > 20) $fatal(1, "%s: no snoop to requester %0d", phase, rn);
    end
    seen = snoop_log.pop_front();
    want = want_snoop(job, rn, forward, stash);
    if (seen.flit != want) begin
      $fatal(1, "%s: snoop to requester %0d expected %h, seen %h", phase, rn, want, seen.flit);
    end
    seen_cycle = seen.cycle;
    passed++;
  endtask

  task automatic check_done(input snp_done_t want, input int limit);
    snp_done_t seen;
    int waited;
    waited = 0;
    while (done_log.size() == 0) begin
      step();
      if (++waited > limit) $fatal(1, "%s: no done for ID %0d", phase, want.id);
    end
    seen = done_log.pop_front();
    if (seen != want) begin
      $fatal(1, "%s: done expected %p, seen %p", phase, want, seen);
    end
    passed++;
  endtask

  task automatic check_no_done(input int cycles);
    step(cycles);
    if (done_log.size() != 0) $fatal(1, "%s: early done for ID %0d", phase, done_log[0].id);
    passed++;
  endtask

  task automatic check_err(input err_code_e code, input int txn, input node_t src, input int limit,
                           input pa_t addr = '0);
    err_event_t seen;
    int waited;
    waited = 0;
    while (err_log.size() == 0) begin
      step();
      if (++waited > limit) $fatal(1, "%s: no error event %0d", phase, code);
    end
    seen = err_log.pop_front();
    if (seen.code != code || seen.txn_id != txn_t'(txn) || seen.src_id != src || seen.addr != addr) begin
      $fatal(1, "%s: error expected code %0d txn %0d src %02h addr %h, seen code %0d txn %0d src %02h addr %h",
             phase, code, txn, src, addr, seen.code, seen.txn_id, seen.src_id, seen.addr);
    end
    passed++;
  endtask

  // One snoop leaves at the next edge while TXSNP is otherwise held
  task automatic release_snoop();
    snp_ready <= 1'b1;
    step();
    snp_ready <= 1'b0;
  endtask

  task automatic check_quiet();
    step(4);
    expect_true(done_log.size() == 0 && err_log.size() == 0 && snoop_log.size() == 0,
                "no stray done, error or snoop");
    expect_true(expect_snp == '0, "no snoop data expected when idle");
  endtask

  // The beats of a phase that count, by their order in the phase. Each
  // counted beat is flagged in the cycle after it arrives.
  task automatic check_counted(input bit want[$]);
    step(2);
    expect_true(beat_cycles.size() == want.size(), $sformatf("%0d beats", want.size()));
    foreach (want[index]) begin
      bit seen;
      seen = 1'b0;
      foreach (counted_cycles[flag]) seen |= (counted_cycles[flag] == beat_cycles[index] + 1);
      if (seen != want[index]) begin
        $fatal(1, "%s: beat %0d of the phase counted %0b, expected %0b", phase, index, seen,
               want[index]);
      end
    end
    expect_true(counted_cycles.size() == want.sum() with (int'(item)),
                "no other beat counted");
    beat_cycles.delete();
    counted_cycles.delete();
  endtask

  function automatic snp_done_t empty_done(input int id);
    snp_done_t summary;
    summary = '0;
    summary.id = id_t'(id);
    summary.fwd_state = RESP_I;
    return summary;
  endfunction

  initial begin
    snp_job_t  job;
    snp_done_t want;
    longint    first;
    longint    seen_cycle;
    passed = 0;
    cycle = 0;
    phase = "reset";
    rst_n = 1'b0;
    trk_job_valid = 1'b0;
    trk_job = '0;
    binv_job_valid = 1'b0;
    binv_job = '0;
    snp_ready = 1'b1;
    rxrsp_valid = 1'b0;
    rxrsp = '0;
    rxdat_valid = 1'b0;
    rxdat = '0;
    step(4);
    rst_n <= 1'b1;
    step(2);

    // Three targets, one snoop per cycle from the lowest, one of them with data
    phase = "multicast";
    job   = make_job(4, SNP_SHARED, 32'h8000_0022);
    send_job(1'b0, job);
    check_snoop(job, 1, 1'b0, first);
    check_snoop(job, 5, 1'b0, seen_cycle);
    expect_true(seen_cycle == first + 1, "second snoop in the next cycle");
    check_snoop(job, 31, 1'b0, seen_cycle);
    expect_true(seen_cycle == first + 2, "third snoop in the cycle after");
    expect_true(expect_snp[4] && $countones(expect_snp) == 1, "snoop data expected on ID 4");
    snoop_rsp(4, 1, RSP_SNP_RESP, RESP_I, RESP_I, RESPERR_OK);
    snoop_rsp(4, 5, RSP_SNP_RESP, RESP_SC, RESP_I, RESPERR_OK);
    snoop_beat(4, 31, DAT_SNP_RESP_DATA, RESP_SD_PD, 0, '1, RESPERR_OK);
    check_no_done(4);
    expect_true(expect_snp[4], "snoop data still expected after one beat");
    snoop_beat(4, 31, DAT_SNP_RESP_DATA, RESP_SD_PD, 1, '1, RESPERR_OK);
    want = empty_done(4);
    want.holders = 32'h8000_0020;
    want.dirty_owner_valid = 1'b1;
    want.dirty_owner = 5'd31;
    want.data_valid = 1'b1;
    want.data_full = 1'b1;
    want.data_dirty = 1'b1;
    check_done(want, 5);
    check_quiet();

    // Forwarding snoop first, then the plain one, the forwarder counted once
    phase = "forwarding";
    job = make_job(7, SNP_SHARED, 32'h0000_0204);
    job.fwd_valid = 1'b1;
    job.fwd_rn = 5'd9;
    job.fwd_opcode = SNP_SHARED_FWD;
    job.fwd_nid = 8'h2a;
    job.fwd_txn_id = 12'h123;
    send_job(1'b1, job);
    check_snoop(job, 9, 1'b1, first);
    check_snoop(job, 2, 1'b0, seen_cycle);
    step(3);
    expect_true(snoop_log.size() == 0, "two snoops for two targets");
    snoop_rsp(7, 2, RSP_SNP_RESP, RESP_I, RESP_I, RESPERR_OK);
    check_no_done(4);
    snoop_rsp(7, 9, RSP_SNP_RESP_FWDED, RESP_SD, RESP_SC, RESPERR_OK);
    want = empty_done(7);
    want.holders = 32'h0000_0200;
    want.dirty_owner_valid = 1'b1;
    want.dirty_owner = 5'd9;
    want.fwded = 1'b1;
    want.fwd_state = RESP_SC;
    check_done(want, 5);
    check_quiet();

    // The forwarder cannot forward a partial line and returns it to the home
    phase = "partial_data";
    job = make_job(12, SNP_ONCE, '0);
    job.fwd_valid = 1'b1;
    job.fwd_rn = 5'd6;
    job.fwd_opcode = SNP_ONCE_FWD;
    job.fwd_nid = 8'h21;
    job.fwd_txn_id = 12'h010;
    send_job(1'b0, job);
    check_snoop(job, 6, 1'b1, first);
    snoop_beat(12, 6, DAT_SNP_RESP_DATA_PTL, RESP_I_PD, 0, '1, RESPERR_OK);
    snoop_beat(12, 6, DAT_SNP_RESP_DATA_PTL, RESP_I_PD, 1, 32'hffff_fff0, RESPERR_OK);
    want = empty_done(12);
    want.data_valid = 1'b1;
    want.data_dirty = 1'b1;
    check_done(want, 5);
    check_quiet();

    // Forwarded with dirty data to the home as well
    phase = "forwarded_data";
    job = make_job(8, SNP_UNIQUE, '0);
    job.fwd_valid = 1'b1;
    job.fwd_rn = 5'd3;
    job.fwd_opcode = SNP_UNIQUE_FWD;
    job.fwd_nid = 8'h22;
    job.fwd_txn_id = 12'h011;
    send_job(1'b0, job);
    check_snoop(job, 3, 1'b1, first);
    rxdat_valid <= 1'b1;
    rxdat <= '0;
    rxdat.opcode <= DAT_SNP_RESP_DATA_FWDED;
    rxdat.txn_id <= 12'd8;
    rxdat.src_id <= RN_BASE + 8'd3;
    rxdat.resp <= RESP_I_PD;
    rxdat.fwd_state <= RESP_UC;
    rxdat.be <= '1;
    step();
    rxdat.data_id <= 2'd1;
    step();
    rxdat_valid <= 1'b0;
    want = empty_done(8);
    want.data_valid = 1'b1;
    want.data_full = 1'b1;
    want.data_dirty = 1'b1;
    want.fwded = 1'b1;
    want.fwd_state = RESP_UC;
    check_done(want, 5);
    check_quiet();

    // Two data responses with their beats interleaved, and a response in the
    // same cycle as a data beat of the same job
    phase = "interleaved";
    job   = make_job(15, SNP_ONCE, 32'h0000_0016);
    send_job(1'b0, job);
    check_snoop(job, 1, 1'b0, first);
    check_snoop(job, 2, 1'b0, first);
    check_snoop(job, 4, 1'b0, first);
    snoop_beat(15, 1, DAT_SNP_RESP_DATA, RESP_SC, 0, '1, RESPERR_OK);
    snoop_beat(15, 2, DAT_SNP_RESP_DATA, RESP_SC, 1, '1, RESPERR_OK);
    rxrsp_valid <= 1'b1;
    rxrsp <= '0;
    rxrsp.opcode <= RSP_SNP_RESP;
    rxrsp.txn_id <= 12'd15;
    rxrsp.src_id <= RN_BASE + 8'd4;
    rxrsp.resp <= RESP_I;
    snoop_beat(15, 2, DAT_SNP_RESP_DATA, RESP_SC, 0, '1, RESPERR_OK);
    rxrsp_valid <= 1'b0;
    check_no_done(4);
    snoop_beat(15, 1, DAT_SNP_RESP_DATA, RESP_SC, 1, '1, RESPERR_OK);
    want = empty_done(15);
    want.holders = 32'h0000_0006;
    want.data_valid = 1'b1;
    want.data_full = 1'b1;
    check_done(want, 5);
    check_quiet();

    // Responses that do not belong to a job
    phase = "unexpected";
    snoop_rsp(40, 0, RSP_SNP_RESP, RESP_I, RESP_I, RESPERR_OK);
    check_err(ERR_UNEXPECTED_RSP, 40, RN_BASE, 4);
    job = make_job(13, SNP_MAKE_INVALID, 32'h0000_0010);
    send_job(1'b0, job);
    check_snoop(job, 4, 1'b0, first);
    expect_true(!expect_snp[13], "no snoop data expected for SnpMakeInvalid");
    snoop_rsp(13, 6, RSP_SNP_RESP, RESP_I, RESP_I, RESPERR_OK);
    check_err(ERR_UNEXPECTED_RSP, 13, RN_BASE + 8'd6, 4);
    snoop_beat(13, 7, DAT_SNP_RESP_DATA, RESP_I_PD, 0, '1, RESPERR_OK);
    check_err(ERR_UNEXPECTED_DAT, 13, RN_BASE + 8'd7, 4);
    rxrsp_valid <= 1'b1;
    rxrsp <= '0;
    rxrsp.opcode <= RSP_SNP_RESP;
    rxrsp.txn_id <= 12'd13;
    rxrsp.src_id <= 8'h10;
    step();
    rxrsp_valid <= 1'b0;
    check_err(ERR_UNEXPECTED_RSP, 13, 8'h10, 4);
    check_no_done(3);
    snoop_rsp(13, 4, RSP_SNP_RESP, RESP_I, RESP_I, RESPERR_OK);
    check_done(empty_done(13), 5);
    snoop_rsp(13, 4, RSP_SNP_RESP, RESP_I, RESP_I, RESPERR_OK);
    check_err(ERR_UNEXPECTED_RSP, 13, RN_BASE + 8'd4, 4);
    check_quiet();

    // A beat with DataID 2 or 3 is dropped and logged, and the job still
    // waits for its real second beat
    phase = "data_id_2_3";
    job   = make_job(26, SNP_SHARED, 32'h0000_0400);
    send_job(1'b0, job);
    check_snoop(job, 10, 1'b0, first);
    snoop_beat(26, 10, DAT_SNP_RESP_DATA, RESP_SC, 0, '1, RESPERR_OK);
    snoop_beat(26, 10, DAT_SNP_RESP_DATA, RESP_SC, 2, '1, RESPERR_OK);
    check_err(ERR_UNEXPECTED_DAT, 26, RN_BASE + 8'd10, 4);
    check_no_done(4);
    expect_true(expect_snp[26], "snoop data still expected after a beat with DataID 2");
    snoop_beat(26, 10, DAT_SNP_RESP_DATA, RESP_SC, 3, '1, RESPERR_OK);
    check_err(ERR_UNEXPECTED_DAT, 26, RN_BASE + 8'd10, 4);
    check_no_done(4);
    snoop_beat(26, 10, DAT_SNP_RESP_DATA, RESP_SC, 1, '1, RESPERR_OK);
    want = empty_done(26);
    want.holders = 32'h0000_0400;
    want.data_valid = 1'b1;
    want.data_full = 1'b1;
    check_done(want, 5);
    check_quiet();

    // A response and a data beat from one target in one cycle: the response
    // is the answer, and the beat is a second answer, dropped and logged
    phase = "response_and_beat_together";
    job   = make_job(27, SNP_SHARED, 32'h0000_1800);
    send_job(1'b0, job);
    check_snoop(job, 11, 1'b0, first);
    check_snoop(job, 12, 1'b0, first);
    rxrsp_valid <= 1'b1;
    rxrsp <= '0;
    rxrsp.opcode <= RSP_SNP_RESP;
    rxrsp.txn_id <= 12'd27;
    rxrsp.src_id <= RN_BASE + 8'd11;
    rxrsp.resp <= RESP_I;
    snoop_beat(27, 11, DAT_SNP_RESP_DATA, RESP_SC, 0, '1, RESPERR_OK);
    rxrsp_valid <= 1'b0;
    check_err(ERR_UNEXPECTED_DAT, 27, RN_BASE + 8'd11, 4);
    snoop_rsp(27, 12, RSP_SNP_RESP, RESP_I, RESP_I, RESPERR_OK);
    check_done(empty_done(27), 5);
    snoop_beat(27, 11, DAT_SNP_RESP_DATA, RESP_SC, 1, '1, RESPERR_OK);
    check_err(ERR_UNEXPECTED_DAT, 27, RN_BASE + 8'd11, 4);
    check_quiet();

    // Data to a dataless snoop is dropped by the buffer, so we log each beat,
    // and the summary claims no data
    phase = "data_to_dataless_snoop";
    job   = make_job(24, SNP_MAKE_INVALID, 32'h0000_0100);
    send_job(1'b0, job);
    check_snoop(job, 8, 1'b0, first);
    expect_true(!expect_snp[24], "no snoop data expected for SnpMakeInvalid");
    snoop_beat(24, 8, DAT_SNP_RESP_DATA, RESP_I_PD, 0, '1, RESPERR_OK);
    check_err(ERR_UNEXPECTED_DAT, 24, RN_BASE + 8'd8, 4);
    snoop_beat(24, 8, DAT_SNP_RESP_DATA, RESP_I_PD, 1, '1, RESPERR_OK);
    check_err(ERR_UNEXPECTED_DAT, 24, RN_BASE + 8'd8, 4);
    check_done(empty_done(24), 5);
    check_quiet();

    // Anything on the sink DBID is dropped without a log entry
    phase = "sink_dbid";
    snoop_rsp(int'(SINK_DBID), 3, RSP_SNP_RESP, RESP_I, RESP_I, RESPERR_OK);
    snoop_beat(int'(SINK_DBID), 3, DAT_SNP_RESP_DATA, RESP_I_PD, 0, '1, RESPERR_OK);
    snoop_beat(int'(SINK_DBID), 3, DAT_SNP_RESP_DATA, RESP_I_PD, 1, '1, RESPERR_OK);
    check_quiet();

    // A response error is carried in the summary and logged
    phase = "response_error";
    job   = make_job(14, SNP_CLEAN_INVALID, 32'h0000_0001);
    send_job(1'b1, job);
    check_snoop(job, 0, 1'b0, first);
    snoop_rsp(14, 0, RSP_SNP_RESP, RESP_I, RESP_I, RESPERR_DERR);
    check_err(ERR_SNOOP, 14, RN_BASE, 4, {job.line, 6'b0});
    want = empty_done(14);
    want.err = 1'b1;
    check_done(want, 5);
    check_quiet();

    // Errors on two open jobs are logged with each job's own line, and a reused ID
    // logs its new line
    phase = "error_line_per_id";
    begin
      snp_job_t other;
      job = make_job(30, SNP_SHARED, 32'h0000_0004);
      job.line = line_t'(46'h2a_5555_0000);
      other = make_job(31, SNP_UNIQUE, 32'h0000_0008);
      other.line = line_t'(46'h0f_0000_1234);
      send_job(1'b0, job);
      send_job(1'b1, other);
      check_snoop(job, 2, 1'b0, first);
      check_snoop(other, 3, 1'b0, first);
      snoop_beat(31, 3, DAT_SNP_RESP_DATA, RESP_I_PD, 0, '1, RESPERR_OK);
      snoop_beat(31, 3, DAT_SNP_RESP_DATA, RESP_I_PD, 1, '1, RESPERR_DERR);
      check_err(ERR_SNOOP, 31, RN_BASE + 8'd3, 4, {other.line, 6'b0});
      snoop_rsp(30, 2, RSP_SNP_RESP, RESP_SC, RESP_I, RESPERR_NDERR);
      check_err(ERR_SNOOP, 30, RN_BASE + 8'd2, 4, {job.line, 6'b0});
      step(4);
      done_log.delete();
      job.line = line_t'(46'h00_0777_7000);
      send_job(1'b0, job);
      check_snoop(job, 2, 1'b0, first);
      snoop_rsp(30, 2, RSP_SNP_RESP, RESP_I, RESP_I, RESPERR_DERR);
      check_err(ERR_SNOOP, 30, RN_BASE + 8'd2, 4, {job.line, 6'b0});
      step(4);
      done_log.delete();
    end
    check_quiet();

    // A job with no target is done at once
    phase = "no_targets";
    send_job(1'b0, make_job(16, SNP_UNIQUE, '0));
    check_done(empty_done(16), 5);
    check_quiet();

    // A StashOnce job snoops its target alone, which accepts with DataPull
    phase = "stash_accept";
    job = make_job(33, SNP_STASH_SHARED, 32'h0002_0000);
    job.stash_valid = 1'b1;
    job.stash_rn = 5'd17;
    job.stash_opcode = SNP_STASH_SHARED;
    job.fwd_nid = 8'h2b;
    job.fwd_txn_id = 12'h0aa;
    send_job(1'b0, job);
    check_snoop(job, 17, 1'b0, first, 1'b1);
    step(3);
    expect_true(snoop_log.size() == 0, "one stash snoop for one target");
    expect_true(!expect_snp[33], "no snoop data expected for a stash snoop");
    snoop_rsp(33, 17, RSP_SNP_RESP, RESP_I, RESP_I, RESPERR_OK, 1'b1);
    want = empty_done(33);
    want.data_pull = 1'b1;
    check_done(want, 5);
    check_quiet();

    // The same target declines a SnpStashUnique
    phase = "stash_decline";
    job = make_job(34, SNP_STASH_UNIQUE, 32'h0000_0001);
    job.stash_valid = 1'b1;
    job.stash_rn = 5'd0;
    job.stash_opcode = SNP_STASH_UNIQUE;
    send_job(1'b1, job);
    check_snoop(job, 0, 1'b0, first, 1'b1);
    snoop_rsp(34, 0, RSP_SNP_RESP, RESP_I, RESP_I, RESPERR_OK, 1'b0);
    check_done(empty_done(34), 5);
    check_quiet();

    // A WriteUniqueFullStash job sends the stash snoop to T first and
    // SnpMakeInvalid to the others. DataPull from anyone but T is ignored,
    // and T's answer counts whenever it arrives.
    phase = "stash_with_others";
    job = make_job(35, SNP_MAKE_INVALID, 32'h8040_0009);
    job.stash_valid = 1'b1;
    job.stash_rn = 5'd22;
    job.stash_opcode = SNP_MAKE_INVALID_STASH;
    send_job(1'b0, job);
    check_snoop(job, 22, 1'b0, first, 1'b1);
    check_snoop(job, 0, 1'b0, seen_cycle);
    expect_true(seen_cycle == first + 1, "first plain snoop in the next cycle");
    check_snoop(job, 3, 1'b0, seen_cycle);
    check_snoop(job, 31, 1'b0, seen_cycle);
    expect_true(seen_cycle == first + 3, "one snoop per cycle");
    step(3);
    expect_true(snoop_log.size() == 0, "T snooped once although it is in the targets");
    snoop_rsp(35, 0, RSP_SNP_RESP, RESP_I, RESP_I, RESPERR_OK, 1'b1);
    snoop_rsp(35, 31, RSP_SNP_RESP, RESP_I, RESP_I, RESPERR_OK, 1'b1);
    snoop_rsp(35, 22, RSP_SNP_RESP, RESP_I, RESP_I, RESPERR_OK, 1'b1);
    check_no_done(4);
    snoop_rsp(35, 3, RSP_SNP_RESP, RESP_I, RESP_I, RESPERR_OK, 1'b0);
    want = empty_done(35);
    want.data_pull = 1'b1;
    check_done(want, 5);
    check_quiet();

    // T declines while the others set DataPull, which counts for nothing
    phase = "stash_others_pull";
    job = make_job(36, SNP_MAKE_INVALID, 32'h0000_0300);
    job.stash_valid = 1'b1;
    job.stash_rn = 5'd9;
    job.stash_opcode = SNP_MAKE_INVALID_STASH;
    send_job(1'b0, job);
    check_snoop(job, 9, 1'b0, first, 1'b1);
    check_snoop(job, 8, 1'b0, seen_cycle);
    snoop_rsp(36, 8, RSP_SNP_RESP, RESP_I, RESP_I, RESPERR_OK, 1'b1);
    snoop_rsp(36, 9, RSP_SNP_RESP, RESP_I, RESP_I, RESPERR_OK, 1'b0);
    check_done(empty_done(36), 5);
    check_quiet();

    // DataPull on a plain snoop and on a forwarding snoop is ignored, and a
    // reused ID forgets its earlier stash target
    phase = "pull_outside_stash";
    job = make_job(33, SNP_CLEAN_INVALID, 32'h0002_0000);
    send_job(1'b0, job);
    check_snoop(job, 17, 1'b0, first);
    snoop_rsp(33, 17, RSP_SNP_RESP, RESP_I, RESP_I, RESPERR_OK, 1'b1);
    check_done(empty_done(33), 5);
    job = make_job(37, SNP_SHARED, 32'h0000_0010);
    job.fwd_valid = 1'b1;
    job.fwd_rn = 5'd4;
    job.fwd_opcode = SNP_SHARED_FWD;
    job.fwd_nid = 8'h31;
    job.fwd_txn_id = 12'h025;
    send_job(1'b0, job);
    check_snoop(job, 4, 1'b1, first);
    snoop_rsp(37, 4, RSP_SNP_RESP_FWDED, RESP_SC, RESP_SC, RESPERR_OK, 1'b1);
    want = empty_done(37);
    want.holders = 32'h0000_0010;
    want.fwded = 1'b1;
    want.fwd_state = RESP_SC;
    check_done(want, 5);
    check_quiet();

    // A stash response with an error is logged and its DataPull still counts
    phase = "stash_error";
    job = make_job(38, SNP_STASH_SHARED, 32'h0000_0040);
    job.stash_valid = 1'b1;
    job.stash_rn = 5'd6;
    job.stash_opcode = SNP_STASH_SHARED;
    send_job(1'b1, job);
    check_snoop(job, 6, 1'b0, first, 1'b1);
    snoop_rsp(38, 6, RSP_SNP_RESP, RESP_I, RESP_I, RESPERR_NDERR, 1'b1);
    check_err(ERR_SNOOP, 38, RN_BASE + 8'd6, 4, {job.line, 6'b0});
    want = empty_done(38);
    want.data_pull = 1'b1;
    want.err = 1'b1;
    check_done(want, 5);
    check_quiet();

    // Back-to-back jobs keep TXSNP busy, and backpressure holds the flit
    phase = "back_to_back_and_backpressure";
    begin
      snp_job_t second;
      job = make_job(17, SNP_CLEAN, 32'h0000_0003);
      second = make_job(18, SNP_CLEAN, 32'h0000_0004);
      send_job(1'b0, job);
      send_job(1'b0, second);
      check_snoop(job, 0, 1'b0, first);
      check_snoop(job, 1, 1'b0, seen_cycle);
      expect_true(seen_cycle == first + 1, "second snoop of the job in the next cycle");
      check_snoop(second, 2, 1'b0, seen_cycle);
      expect_true(seen_cycle == first + 2, "next job's snoop without a bubble");
      job = make_job(19, SNP_CLEAN, 32'h0000_0030);
      snp_ready <= 1'b0;
      send_job(1'b1, job);
      step(5);
      expect_true(snp_valid && snp.tgt_id == RN_BASE + 8'd4 && snoop_log.size() == 0,
                  "snoop held while not ready");
      snp_ready <= 1'b1;
      check_snoop(job, 4, 1'b0, first);
      check_snoop(job, 5, 1'b0, first);
      snoop_rsp(17, 0, RSP_SNP_RESP, RESP_SC, RESP_I, RESPERR_OK);
      snoop_rsp(18, 2, RSP_SNP_RESP, RESP_I, RESP_I, RESPERR_OK);
      snoop_rsp(17, 1, RSP_SNP_RESP, RESP_I, RESP_I, RESPERR_OK);
      snoop_rsp(19, 4, RSP_SNP_RESP, RESP_I, RESP_I, RESPERR_OK);
      snoop_rsp(19, 5, RSP_SNP_RESP, RESP_UC, RESP_I, RESPERR_OK);
      want = empty_done(18);
      check_done(want, 5);
      want = empty_done(17);
      want.holders = 32'h0000_0001;
      check_done(want, 5);
      want = empty_done(19);
      want.holders = 32'h0000_0020;
      check_done(want, 5);
    end
    check_quiet();

    // A target that repeats a DataID: the repeat is a stray, dropped and
    // logged, whether it comes in the next cycle or later, and the job waits
    // for the other DataID
    phase = "repeated_data_id";
    beat_cycles.delete();
    counted_cycles.delete();
    job = make_job(36, SNP_SHARED, 32'h0000_4200);
    send_job(1'b0, job);
    check_snoop(job, 9, 1'b0, first);
    check_snoop(job, 14, 1'b0, first);
    snoop_rsp(36, 14, RSP_SNP_RESP, RESP_I, RESP_I, RESPERR_OK);
    snoop_beat(36, 9, DAT_SNP_RESP_DATA, RESP_SC, 0, '1, RESPERR_OK);
    snoop_beat(36, 9, DAT_SNP_RESP_DATA, RESP_SC, 0, '1, RESPERR_OK);
    check_err(ERR_UNEXPECTED_DAT, 36, RN_BASE + 8'd9, 4);
    check_no_done(4);
    expect_true(expect_snp[36], "snoop data still expected after a repeated beat 0");
    snoop_beat(36, 9, DAT_SNP_RESP_DATA, RESP_SC, 0, 32'h0000_ffff, RESPERR_OK);
    check_err(ERR_UNEXPECTED_DAT, 36, RN_BASE + 8'd9, 4);
    check_no_done(4);
    snoop_beat(36, 9, DAT_SNP_RESP_DATA, RESP_SC, 1, '1, RESPERR_OK);
    want = empty_done(36);
    want.holders = 32'h0000_0200;
    want.data_valid = 1'b1;
    want.data_full = 1'b1;
    check_done(want, 5);
    check_counted('{1'b1, 1'b0, 1'b0, 1'b1});
    check_quiet();

    // Beat 1 before beat 0 in consecutive cycles, and a third beat right
    // behind them while the second is still being counted
    phase = "beats_reversed_then_third";
    beat_cycles.delete();
    counted_cycles.delete();
    job = make_job(37, SNP_UNIQUE, 32'h0000_0008);
    send_job(1'b1, job);
    check_snoop(job, 3, 1'b0, first);
    snoop_beat(37, 3, DAT_SNP_RESP_DATA_PTL, RESP_I_PD, 1, 32'h0000_00ff, RESPERR_OK);
    snoop_beat(37, 3, DAT_SNP_RESP_DATA_PTL, RESP_I_PD, 0, '1, RESPERR_OK);
    snoop_beat(37, 3, DAT_SNP_RESP_DATA_PTL, RESP_I_PD, 0, '1, RESPERR_OK);
    want = empty_done(37);
    want.data_valid = 1'b1;
    want.data_dirty = 1'b1;
    check_done(want, 5);
    check_err(ERR_UNEXPECTED_DAT, 37, RN_BASE + 8'd3, 4);
    check_counted('{1'b1, 1'b1, 1'b0});
    check_quiet();

    // Beats from nodes that are not targets of a job that expects data
    phase = "beat_from_other_node";
    beat_cycles.delete();
    counted_cycles.delete();
    job = make_job(38, SNP_UNIQUE, 32'h0000_0004);
    send_job(1'b0, job);
    check_snoop(job, 2, 1'b0, first);
    expect_true(expect_snp[38], "snoop data expected on ID 38");
    snoop_beat(38, 6, DAT_SNP_RESP_DATA, RESP_I_PD, 0, '1, RESPERR_OK);
    check_err(ERR_UNEXPECTED_DAT, 38, RN_BASE + 8'd6, 4);
    rxdat_valid <= 1'b1;
    rxdat <= '0;
    rxdat.opcode <= DAT_SNP_RESP_DATA;
    rxdat.txn_id <= 12'd38;
    rxdat.src_id <= 8'h10;
    rxdat.be <= '1;
    step();
    rxdat_valid <= 1'b0;
    check_err(ERR_UNEXPECTED_DAT, 38, 8'h10, 4);
    check_no_done(3);
    snoop_beat(38, 2, DAT_SNP_RESP_DATA, RESP_I_PD, 0, '1, RESPERR_OK);
    snoop_beat(38, 2, DAT_SNP_RESP_DATA, RESP_I_PD, 1, '1, RESPERR_OK);
    want = empty_done(38);
    want.data_valid = 1'b1;
    want.data_full = 1'b1;
    want.data_dirty = 1'b1;
    check_done(want, 5);
    check_counted('{1'b0, 1'b0, 1'b1, 1'b1});
    check_quiet();

    // A beat in the cycle after its target's SnpResp, and one much later
    phase = "beat_after_response";
    beat_cycles.delete();
    counted_cycles.delete();
    job = make_job(39, SNP_SHARED, 32'h0000_0030);
    send_job(1'b0, job);
    check_snoop(job, 4, 1'b0, first);
    check_snoop(job, 5, 1'b0, first);
    snoop_rsp(39, 4, RSP_SNP_RESP, RESP_SC, RESP_I, RESPERR_OK);
    snoop_beat(39, 4, DAT_SNP_RESP_DATA, RESP_SC, 0, '1, RESPERR_OK);
    check_err(ERR_UNEXPECTED_DAT, 39, RN_BASE + 8'd4, 4);
    step(3);
    snoop_beat(39, 4, DAT_SNP_RESP_DATA, RESP_SC, 1, '1, RESPERR_OK);
    check_err(ERR_UNEXPECTED_DAT, 39, RN_BASE + 8'd4, 4);
    check_no_done(3);
    snoop_beat(39, 5, DAT_SNP_RESP_DATA, RESP_SC, 0, '1, RESPERR_OK);
    snoop_beat(39, 5, DAT_SNP_RESP_DATA, RESP_SC, 1, '1, RESPERR_OK);
    want = empty_done(39);
    want.holders = 32'h0000_0030;
    want.data_valid = 1'b1;
    want.data_full = 1'b1;
    check_done(want, 5);
    check_counted('{1'b0, 1'b0, 1'b1, 1'b1});
    check_quiet();

    // Answers before the snoop to their source has left are strays: the
    // job is still queued behind a job held by TXSNP backpressure, and then
    // its first snoop has left but not the one to the second target
    phase = "answer_before_snoop";
    beat_cycles.delete();
    counted_cycles.delete();
    begin
      snp_job_t blocker;
      blocker = make_job(40, SNP_CLEAN_INVALID, 32'h0000_0001);
      job = make_job(41, SNP_UNIQUE, 32'h0000_0006);
      snp_ready <= 1'b0;
      send_job(1'b0, blocker);
      send_job(1'b0, job);
      step(3);
      expect_true(expect_snp[41], "snoop data expected on ID 41 while queued");
      snoop_beat(41, 1, DAT_SNP_RESP_DATA, RESP_I_PD, 0, '1, RESPERR_OK);
      check_err(ERR_UNEXPECTED_DAT, 41, RN_BASE + 8'd1, 4);
      snoop_rsp(41, 2, RSP_SNP_RESP, RESP_I, RESP_I, RESPERR_OK);
      check_err(ERR_UNEXPECTED_RSP, 41, RN_BASE + 8'd2, 4);
      release_snoop();
      step(3);
      release_snoop();
      step(2);
      expect_true(snp_valid && snp.tgt_id == RN_BASE + 8'd2, "snoop to requester 2 held");
      snoop_beat(41, 2, DAT_SNP_RESP_DATA, RESP_I_PD, 0, '1, RESPERR_OK);
      check_err(ERR_UNEXPECTED_DAT, 41, RN_BASE + 8'd2, 4);
      snoop_beat(41, 1, DAT_SNP_RESP_DATA, RESP_I_PD, 0, 32'h0000_00ff, RESPERR_OK);
      snoop_beat(41, 1, DAT_SNP_RESP_DATA, RESP_I_PD, 1, 32'h0000_00ff, RESPERR_OK);
      snp_ready <= 1'b1;
      check_snoop(blocker, 0, 1'b0, first);
      check_snoop(job, 1, 1'b0, seen_cycle);
      check_snoop(job, 2, 1'b0, seen_cycle);
      snoop_rsp(40, 0, RSP_SNP_RESP, RESP_I, RESP_I, RESPERR_OK);
      check_done(empty_done(40), 5);
      check_no_done(3);
      snoop_rsp(41, 2, RSP_SNP_RESP, RESP_I, RESP_I, RESPERR_OK);
      want = empty_done(41);
      want.data_valid = 1'b1;
      want.data_dirty = 1'b1;
      check_done(want, 5);
      check_counted('{1'b0, 1'b0, 1'b1, 1'b1});
    end
    check_quiet();

    // A stray beat with DERR beside clean answers leaves the summary clean,
    // and a response error and a stray beat in one cycle are both logged,
    // the response's first
    phase = "stray_error_and_two_events";
    beat_cycles.delete();
    counted_cycles.delete();
    job = make_job(42, SNP_SHARED, 32'h0000_0300);
    send_job(1'b0, job);
    check_snoop(job, 8, 1'b0, first);
    check_snoop(job, 9, 1'b0, first);
    snoop_beat(42, 7, DAT_SNP_RESP_DATA, RESP_SC_PD, 0, 32'h0000_000f, RESPERR_DERR);
    check_err(ERR_UNEXPECTED_DAT, 42, RN_BASE + 8'd7, 4);
    rxrsp_valid <= 1'b1;
    rxrsp <= '0;
    rxrsp.opcode <= RSP_SNP_RESP;
    rxrsp.txn_id <= 12'd42;
    rxrsp.src_id <= RN_BASE + 8'd8;
    rxrsp.resp <= RESP_SC;
    rxrsp.resp_err <= RESPERR_NDERR;
    snoop_beat(42, 6, DAT_SNP_RESP_DATA, RESP_I_PD, 1, '1, RESPERR_OK);
    rxrsp_valid <= 1'b0;
    check_err(ERR_SNOOP, 42, RN_BASE + 8'd8, 4, {job.line, 6'b0});
    check_err(ERR_UNEXPECTED_DAT, 42, RN_BASE + 8'd6, 2);
    snoop_rsp(42, 9, RSP_SNP_RESP, RESP_I, RESP_I, RESPERR_OK);
    want = empty_done(42);
    want.holders = 32'h0000_0100;
    want.err = 1'b1;
    check_done(want, 5);
    check_counted('{1'b0, 1'b0});
    check_quiet();

    // The same stray beat with DERR beside a clean job
    phase = "stray_error_clean_job";
    job = make_job(43, SNP_SHARED, 32'h0000_0400);
    send_job(1'b0, job);
    check_snoop(job, 10, 1'b0, first);
    snoop_beat(43, 11, DAT_SNP_RESP_DATA, RESP_SD_PD, 0, '1, RESPERR_DERR);
    check_err(ERR_UNEXPECTED_DAT, 43, RN_BASE + 8'd11, 4);
    snoop_beat(43, 10, DAT_SNP_RESP_DATA, RESP_SC, 1, '1, RESPERR_OK);
    snoop_beat(43, 10, DAT_SNP_RESP_DATA, RESP_SC, 0, '1, RESPERR_OK);
    want = empty_done(43);
    want.holders = 32'h0000_0400;
    want.data_valid = 1'b1;
    want.data_full = 1'b1;
    check_done(want, 5);
    check_quiet();

    // Both job ports busy are taken one per cycle, in turn
    phase = "round_robin";
    begin
      int trk_sent;
      int binv_sent;
      int last_port;
      trk_sent  = 0;
      binv_sent = 0;
      last_port = -1;
      trk_job_valid <= 1'b1;
      trk_job <= make_job(20, SNP_UNIQUE, '0);
      binv_job_valid <= 1'b1;
      binv_job <= make_job(88, SNP_UNIQUE, '0);
      while (trk_sent < 4 || binv_sent < 4) begin
        step();
        expect_true(!(trk_job_ready && binv_job_ready), "one job taken per cycle");
        if (trk_job_valid && binv_job_valid && (trk_job_ready || binv_job_ready)) begin
          expect_true(last_port != (trk_job_ready ? 0 : 1), "ports taken in turn");
        end
        if (trk_job_valid && trk_job_ready) begin
          last_port = 0;
          trk_sent++;
          trk_job_valid <= (trk_sent < 4);
          trk_job <= make_job(20 + trk_sent, SNP_UNIQUE, '0);
        end
        if (binv_job_valid && binv_job_ready) begin
          last_port = 1;
          binv_sent++;
          binv_job_valid <= (binv_sent < 4);
          binv_job <= make_job(88 + binv_sent, SNP_UNIQUE, '0);
        end
      end
      step(6);
      expect_true(done_log.size() == 8, "eight jobs done");
      for (int index = 0; index < 8; index++) begin
        int id;
        id = int'(done_log[index].id);
        expect_true((id >= 20 && id < 24) || (id >= 88 && id < 92), "done for a job sent");
      end
      done_log.delete();
    end
    check_quiet();

    // Three jobs behind a held snoop fill the job queue, and each target of
    // each job is snooped exactly once
    phase = "job_queue";
    begin
      snp_job_t queued[3];
      bit found;
      bit done_seen[3];
      queued[0] = make_job(40, SNP_CLEAN_INVALID, 32'h0000_0600);
      queued[1] = make_job(93, SNP_CLEAN_INVALID, 32'h0001_8000);
      queued[2] = make_job(41, SNP_CLEAN_INVALID, 32'h0060_0000);
      snp_ready <= 1'b0;
      send_job(1'b0, queued[0]);
      send_job(1'b1, queued[1]);
      send_job(1'b0, queued[2]);
      step(3);
      expect_true(snoop_log.size() == 0, "no snoop while not ready");
      snp_ready <= 1'b1;
      step(10);
      expect_true(snoop_log.size() == 6, "two snoops for each of three jobs");
      foreach (queued[index]) begin
        for (int rn = 0; rn < NUM_RN; rn++) begin
          if (queued[index].targets[rn]) begin
            found = 1'b0;
            for (int seen = 0; seen < snoop_log.size(); seen++) begin
              if (!found && snoop_log[seen].flit == want_snoop(queued[index], rn, 1'b0)) begin
                snoop_log.delete(seen);
                found = 1'b1;
              end
            end
            expect_true(found, $sformatf("snoop of ID %0d to requester %0d", queued[index].id, rn));
            // Back-to-back calls from this loop left the response valid low
            // in Verilator, so each response is followed by an idle cycle
            snoop_rsp(int'(queued[index].id), rn, RSP_SNP_RESP, RESP_I, RESP_I, RESPERR_OK);
            step();
          end
        end
      end
      step(6);
      expect_true(done_log.size() == 3, "three jobs done");
      done_seen = '{3{1'b0}};
      foreach (done_log[seen]) begin
        foreach (queued[index]) begin
          if (done_log[seen] == empty_done(int'(queued[index].id))) begin
            expect_true(!done_seen[index], $sformatf("one done for ID %0d", queued[index].id));
            done_seen[index] = 1'b1;
          end
        end
      end
      expect_true(done_seen[0] && done_seen[1] && done_seen[2], "a done for every job");
      done_log.delete();
    end
    check_quiet();

    // A response and a data beat in one cycle, first for two jobs and then
    // for one. Each summary folds every answer of its own job and nothing
    // of the other.
    phase = "response_beside_data";
    begin
      snp_job_t  first_job;
      snp_job_t  second_job;
      snp_done_t want_first;
      snp_done_t want_second;
      bit        seen_first;
      bit        seen_second;
      first_job  = make_job(44, SNP_SHARED, 32'h0000_0288);
      second_job = make_job(48, SNP_SHARED, 32'h0000_0800);
      send_job(1'b0, first_job);
      send_job(1'b0, second_job);
      check_snoop(first_job, 3, 1'b0, first);
      check_snoop(first_job, 7, 1'b0, seen_cycle);
      check_snoop(first_job, 9, 1'b0, seen_cycle);
      check_snoop(second_job, 11, 1'b0, seen_cycle);
      fork
        snoop_rsp(44, 3, RSP_SNP_RESP, RESP_SC, RESP_I, RESPERR_OK);
        snoop_beat(48, 11, DAT_SNP_RESP_DATA, RESP_SD_PD, 0, '1, RESPERR_OK);
      join
      step();
      fork
        snoop_rsp(44, 7, RSP_SNP_RESP, RESP_SC, RESP_I, RESPERR_OK);
        snoop_beat(44, 9, DAT_SNP_RESP_DATA, RESP_SD_PD, 0, '1, RESPERR_OK);
      join
      step();
      snoop_beat(48, 11, DAT_SNP_RESP_DATA, RESP_SD_PD, 1, '1, RESPERR_OK);
      step();
      snoop_beat(44, 9, DAT_SNP_RESP_DATA, RESP_SD_PD, 1, '1, RESPERR_OK);
      step(6);

      want_first = empty_done(44);
      want_first.holders = 32'h0000_0288;
      want_first.dirty_owner_valid = 1'b1;
      want_first.dirty_owner = 5'd9;
      want_first.data_valid = 1'b1;
      want_first.data_full = 1'b1;
      want_first.data_dirty = 1'b1;
      want_second = empty_done(48);
      want_second.holders = 32'h0000_0800;
      want_second.dirty_owner_valid = 1'b1;
      want_second.dirty_owner = 5'd11;
      want_second.data_valid = 1'b1;
      want_second.data_full = 1'b1;
      want_second.data_dirty = 1'b1;
      expect_true(done_log.size() == 2, "two jobs done");
      seen_first  = 1'b0;
      seen_second = 1'b0;
      foreach (done_log[index]) begin
        if (done_log[index].id == id_t'(44)) begin
          if (done_log[index] != want_first) begin
            $fatal(1, "%s: done expected %p, seen %p", phase, want_first, done_log[index]);
          end
          seen_first = 1'b1;
        end
        if (done_log[index].id == id_t'(48)) begin
          if (done_log[index] != want_second) begin
            $fatal(1, "%s: done expected %p, seen %p", phase, want_second, done_log[index]);
          end
          seen_second = 1'b1;
        end
      end
      expect_true(seen_first && seen_second, "a done for each job");
      done_log.delete();
    end
    check_quiet();

    $display("tb_snoop: %0d passed, 0 failed", passed);
    $finish;
  end

endmodule

// Ingress, admission and the RXREQ buffer against the reference model
module tb_ingress;
  import ahn_pkg::*;
  import ingress_model_pkg::*;

  localparam int CLOCK_PERIOD = 10;
  localparam int INIT_CYCLES = 24;
  localparam int TEST_CYCLE_LIMIT = 400000;
  localparam int WAIT_LIMIT = 64;
  localparam int OTHER_TAKES_LIMIT = 3;
  localparam node_t HOME_NID = 8'hc0;
  localparam node_t RN_BASE = 8'h40;
  localparam logic [SLICE_W-1:0] SLICE = 4'h5;

  typedef enum int {
    RETIRE_LATENCY,
    RETIRE_GATED
  } retire_mode_e;

  typedef struct {
    int cycle;
    bit pop;
    req_flit_t flit;
    bit retire;
    retire_t retire_info;
    bit outputs_ready;
    bit alloc_valid;
    alloc_t alloc;
    err_event_t err;
    ingress_stat_t stat;
    bit head_done;
    logic [NUM_PART-1:0] debt;
  } cycle_rec_t;

  typedef struct {
    bit grant;
    int grant_class;
    rsp_flit_t flit;
  } rsp_expect_t;

  typedef struct {
    int id;
    int rn;
    int part;
    int grant_class;
    int due;
  } live_t;

  typedef struct {
    int cycle;
    int mins[NUM_PART];
    int maxes[NUM_PART];
  } quota_event_t;

  // Design under test
  logic clk;
  logic rst_n;
  logic credit_enable;
  logic rxreq_valid;
  req_flit_t rxreq_flit;
  logic rxreq_lcrdv;
  logic head_valid;
  req_flit_t head;
  logic next_load;
  req_flit_t next_head;
  logic head_pop;
  logic alloc_valid;
  alloc_t alloc;
  logic retire_valid;
  retire_t retire;
  logic rsp_valid;
  rsp_flit_t rsp;
  logic rsp_ready;
  logic dat_valid;
  dat_send_t dat;
  logic dat_ready;
  cfg_t cfg;
  logic [NUM_PART-1:0] debt;
  ingress_stat_t stat;
  err_event_t err;

  ahn_link_rx #(
      .FLIT_T (req_flit_t),
      .DEPTH  (REQ_QUEUE_DEPTH),
      .CREDITS(RXREQ_CREDITS)
  ) u_rxreq (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_credit_enable(credit_enable),
      .i_valid        (rxreq_valid),
      .i_flit         (rxreq_flit),
      .o_lcrdv        (rxreq_lcrdv),
      .o_head_valid   (head_valid),
      .o_head         (head),
      .o_next_load    (next_load),
      .o_next         (next_head),
      .i_pop          (head_pop)
  );

  ahn_ingress u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_home_nid      (HOME_NID),
      .i_slice_id      (SLICE),
      .i_rn_base       (RN_BASE),
      .i_req_valid     (head_valid),
      .i_req           (head),
      .i_req_next_load (next_load),
      .i_req_next      (next_head),
      .o_req_pop       (head_pop),
      .o_alloc_valid   (alloc_valid),
      .o_alloc         (alloc),
      .i_retire_valid  (retire_valid),
      .i_retire        (retire),
      .o_rsp_valid     (rsp_valid),
      .o_rsp           (rsp),
      .i_rsp_ready     (rsp_ready),
      .o_dat_send_valid(dat_valid),
      .o_dat_send      (dat),
      .i_dat_send_ready(dat_ready),
      .i_cfg           (cfg),
      .i_debt          (debt),
      .o_stat          (stat),
      .o_err           (err)
  );

  // A transmit channel, checked on its own
  logic tx_src_valid[2];
  rsp_flit_t tx_src_flit[2];
  logic tx_src_ready[2];
  logic tx_valid;
  rsp_flit_t tx_flit;
  logic tx_lcrdv;

  ahn_link_tx #(
      .FLIT_T (rsp_flit_t),
      .NUM_SRC(2)
  ) u_txrsp (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_src_valid(tx_src_valid),
      .i_src_flit (tx_src_flit),
      .o_src_ready(tx_src_ready),
      .o_valid    (tx_valid),
      .o_flit     (tx_flit),
      .i_lcrdv    (tx_lcrdv)
  );

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  // Transmit channel state
  bit tx_running;
  rsp_flit_t tx_queue[2][$];
  int tx_expect[2];
  int tx_credits_out;
  int tx_credit_percent;
  int tx_received;
  int tx_alternations;
  int tx_last_source;

  // Test state
  ingress_model model;
  string test_name;
  int cycle;
  int test_start;
  bit running;
  int seed;

  // Requesters
  req_flit_t send_queue[$];
  int link_credits;
  req_flit_t sent[NUM_RN][int];
  req_flit_t retried[NUM_RN][NUM_CLASS][NUM_PART][$];
  bit overflowed[NUM_RN][int];
  int outstanding[NUM_RN];
  int completed[NUM_RN];
  int next_txn[NUM_RN];
  int spare_credits;
  int issued;
  int issue_budget;
  int issue_percent;
  bit rn_active[NUM_RN];
  int rn_limit[NUM_RN];
  int rn_part[NUM_RN];
  int rn_class[NUM_RN];
  int return_percent;
  bit malformed_spend;
  int malformed_spent;
  int rsp_ready_percent;
  int dat_ready_percent;

  // Tracker
  live_t live[$];
  retire_mode_e retire_mode;
  int latency_min;
  int latency_max;
  int retire_gap;
  bit retire_gate;
  int last_retire;
  int retire_part_request;
  int part_latency[NUM_PART];

  // Scoreboard
  cycle_rec_t pending[$];
  rsp_expect_t expect_rsp[$];
  rsp_flit_t arrived_rsp[$];
  dat_send_t expect_dat[$];
  dat_send_t arrived_dat[$];
  quota_event_t quota_events[$];
  int rsp_opcodes[int];
  int grant_log_rn[$];
  int grant_log_part[$];
  int grant_log_class[$];
  int grant_cycles[$];
  int retire_cycles[$];
  int class_grants[NUM_CLASS];
  int credits_seen;
  int last_retire_seen;
  int grants_two_after_retire;
  int grants_seen;

  int passed;
  int failed;
  bit enforce_wait_limit;
  bit order_check;
  int accept_cycle[NUM_RN];
  int same_key_spends;
  bit same_key_watch;

  function automatic int urange(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic void fail(string what);
    $fatal(1, "%s: cycle %0d: %s", test_name, cycle - test_start, what);
  endfunction

  // Configuration
  task automatic set_quotas(int mins[NUM_PART], int maxes[NUM_PART]);
    quota_event_t event_entry;
    for (int p = 0; p < NUM_PART; p++) begin
      cfg.quota_min[p] = ID_W'(mins[p]);
      cfg.quota_max[p] = ID_W'(maxes[p]);
    end
    event_entry.cycle = cycle;
    event_entry.mins  = mins;
    event_entry.maxes = maxes;
    quota_events.push_back(event_entry);
  endtask

  task automatic set_weights(int w0, int w1, int w2, int w3, int age_limit);
    cfg.class_weight[0] = 4'(w0);
    cfg.class_weight[1] = 4'(w1);
    cfg.class_weight[2] = 4'(w2);
    cfg.class_weight[3] = 4'(w3);
    cfg.class_age_limit = 8'(age_limit);
    model.weight[0] = w0;
    model.weight[1] = w1;
    model.weight[2] = w2;
    model.weight[3] = w3;
    model.age_limit = age_limit;
  endtask

  // Requests
  function automatic logic [11:0] take_txn(int rn);
    int txn;
    do begin
      txn = next_txn[rn];
      next_txn[rn] = (next_txn[rn] + 1) % 4096;
    end while (sent[rn].exists(
        txn
    ));
    return 12'(txn);
  endfunction

  function automatic pa_t line_address();
    pa_t addr;
    addr = pa_t'({$urandom, $urandom});
    addr[5:0] = '0;
    addr[9:6] = SLICE;
    return addr;
  endfunction

  function automatic req_flit_t make_request(int rn, int part, int req_class);
    req_flit_t f;
    req_op_e ops[10] = '{
        REQ_READ_SHARED,
        REQ_READ_CLEAN,
        REQ_READ_ONCE,
        REQ_READ_NO_SNP,
        REQ_READ_UNIQUE,
        REQ_READ_NOT_SHARED_DIRTY,
        REQ_EVICT,
        REQ_WRITE_CLEAN_FULL,
        REQ_WRITE_BACK_PTL,
        REQ_WRITE_BACK_FULL
    };
    f = '0;
    f.qos = qos_t'({2'(req_class), 2'(urange(0, 3))});
    f.tgt_id = HOME_NID;
    f.src_id = RN_BASE + node_t'(rn);
    f.txn_id = take_txn(rn);
    f.opcode = ops[urange(0, 9)];
    f.addr = line_address();
    f.size = 3'd6;
    if (f.opcode == REQ_READ_NO_SNP || f.opcode == REQ_READ_ONCE) begin
      f.size = 3'(urange(0, 6));
      f.addr[5:0] = 6'(urange(0, 63)) & ~6'((1 << f.size) - 1);
    end
    f.part_id = part_t'(part);
    f.allow_retry = 1'b1;
    f.exp_comp_ack = 1'($urandom);
    f.excl = 1'($urandom);
    return f;
  endfunction

  task automatic issue(req_flit_t f);
    int rn = int'(f.src_id) - int'(RN_BASE);
    send_queue.push_back(f);
    if (rn >= 0 && rn < NUM_RN && f.opcode != REQ_PCRD_RETURN) begin
      sent[rn][int'(f.txn_id)] = f;
      outstanding[rn]++;
    end
  endtask

  task automatic issue_new(int rn, int part, int req_class);
    issue(make_request(rn, part, req_class));
    issued++;
  endtask

  task automatic generate_traffic();
    if (issued >= issue_budget) return;
    for (int k = 0; k < NUM_RN; k++) begin
      int rn = urange(0, NUM_RN - 1);
      if (rn_active[rn] && outstanding[rn] < rn_limit[rn] && urange(
              0, 99
          ) < issue_percent && issued < issue_budget) begin
        issue_new(rn, (rn_part[rn] < 0) ? urange(0, NUM_PART - 1) : rn_part[rn],
                  (rn_class[rn] < 0) ? urange(0, NUM_CLASS - 1) : rn_class[rn]);
      end
    end
  endtask

  function automatic void finish_request(int rn);
    outstanding[rn]--;
    completed[rn]++;
  endfunction

  // Requester side of a response
  task automatic requester_rsp(rsp_flit_t f);
    int rn = int'(f.tgt_id) - int'(RN_BASE);
    int txn = int'(f.txn_id);
    int c = int'(f.pcrd_type);
    int p = int'(f.part_id);
    req_flit_t r;
    if (rn < 0 || rn >= NUM_RN) return;
    case (f.opcode)
      RSP_RETRY_ACK: begin
        if (!sent[rn].exists(txn))
          fail($sformatf("RetryAck for unknown txn %0d of rn %0d", txn, rn));
        r = sent[rn][txn];
        sent[rn].delete(txn);
        if (overflowed[rn].exists(txn)) begin
          overflowed[rn].delete(txn);
          finish_request(rn);
        end else begin
          retried[rn][c][p].push_back(r);
        end
      end
      RSP_PCRD_GRANT: begin
        credits_seen++;
        if (retried[rn][c][p].size() == 0) begin
          spare_credits++;
        end else if (urange(0, 99) < return_percent) begin
          r = '0;
          r.tgt_id = HOME_NID;
          r.src_id = f.tgt_id;
          r.opcode = REQ_PCRD_RETURN;
          r.pcrd_type = class_t'(c);
          r.part_id = part_t'(p);
          r.qos = qos_t'({2'(c), 2'b00});
          void'(retried[rn][c][p].pop_front());
          finish_request(rn);
          issue(r);
        end else begin
          r = retried[rn][c][p].pop_front();
          r.allow_retry = 1'b0;
          r.pcrd_type = class_t'(c);
          if (malformed_spend) begin
            r.addr[9:6] = SLICE + 4'd1;
            malformed_spent++;
          end
          sent[rn][int'(r.txn_id)] = r;
          send_queue.push_back(r);
        end
      end
      RSP_COMP, RSP_COMP_DBID_RESP: begin
        if (f.resp_err != RESPERR_NDERR) fail("unexpected non-error completion");
        if (!sent[rn].exists(txn)) fail($sformatf("error response for unknown txn %0d", txn));
        sent[rn].delete(txn);
        finish_request(rn);
      end
      RSP_DBID_RESP: begin
        if (f.resp_err != RESPERR_NDERR) fail("unexpected non-error DBIDResp");
        if (!sent[rn].exists(txn)) fail($sformatf("error DBIDResp for unknown txn %0d", txn));
        error_part_done(rn, txn);
      end
      default: fail($sformatf("unexpected response opcode %0d", f.opcode));
    endcase
  endtask

  task automatic requester_dat(dat_send_t d);
    int rn = int'(d.tgt_id) - int'(RN_BASE);
    int txn = int'(d.txn_id);
    if (rn < 0 || rn >= NUM_RN) return;
    if (!sent[rn].exists(txn)) fail($sformatf("error data for unknown txn %0d", txn));
    if (req_kind(sent[rn][txn].opcode) == KIND_ATOMIC) begin
      error_part_done(rn, txn);
    end else begin
      sent[rn].delete(txn);
      finish_request(rn);
    end
  endtask

  // A load, swap or compare atomic is answered with DBIDResp and CompData, in either order
  bit error_half_done[NUM_RN][int];

  task automatic error_part_done(int rn, int txn);
    if (error_half_done[rn].exists(txn)) begin
      error_half_done[rn].delete(txn);
      sent[rn].delete(txn);
      finish_request(rn);
    end else begin
      error_half_done[rn][txn] = 1'b1;
    end
  endtask

  // Tracker side
  task automatic tracker_alloc(alloc_t a);
    live_t entry;
    int rn = int'(a.rn);
    if (!sent[rn].exists(int'(a.txn_id))) fail($sformatf("alloc of unknown txn %0d", a.txn_id));
    sent[rn].delete(int'(a.txn_id));
    entry.id = int'(a.id);
    entry.rn = rn;
    entry.part = int'(a.part_id);
    entry.grant_class = int'(a.qos[3:2]);
    entry.due = cycle + urange(latency_min, latency_max) + part_latency[entry.part];
    live.push_back(entry);
  endtask

  // One retire per cycle at most
  task automatic drive_retire();
    int pick = -1;
    retire_valid = 1'b0;
    retire = '0;
    if (retire_part_request >= 0) begin
      foreach (live[i]) begin
        if (live[i].part == retire_part_request) begin
          pick = i;
          break;
        end
      end
      retire_part_request = -1;
    end else if (retire_mode == RETIRE_LATENCY) begin
      foreach (live[i]) begin
        if (live[i].due <= cycle) begin
          pick = i;
          break;
        end
      end
    end else if (retire_gate && live.size() > 0 && cycle - last_retire >= retire_gap) begin
      pick = 0;
    end
    if (pick >= 0) begin
      retire_valid = 1'b1;
      retire.id = id_t'(live[pick].id);
      retire.part_id = part_t'(live[pick].part);
      retire.req_class = class_t'(live[pick].grant_class);
      last_retire = cycle;
      finish_request(live[pick].rn);
      live.delete(pick);
    end
  endtask

  // Scoreboard
  task automatic check_head(cycle_rec_t r);
    expect_t e;
    bit want_alloc;
    if (!r.pop) begin
      if (r.alloc_valid || r.err.valid || r.stat.retry) fail("output without a request");
      return;
    end
    e = model.head(r.flit);
    want_alloc = e.outcome == OUT_ACCEPT || e.outcome == OUT_CREDIT_ACCEPT;
    if (want_alloc && int'(r.flit.src_id - RN_BASE) < NUM_RN)
      accept_cycle[int'(r.flit.src_id-RN_BASE)] = r.cycle;
    if (r.alloc_valid != want_alloc)
      fail($sformatf(
           "txn %0d from node %0h: alloc %0d, expected %0d (outcome %s)",
           r.flit.txn_id,
           r.flit.src_id,
           r.alloc_valid,
           want_alloc,
           e.outcome.name()
           ));
    if (want_alloc) begin
      alloc_t a;
      a = '0;
      a.id = id_t'(e.id);
      a.rn = rn_t'(r.flit.src_id - RN_BASE);
      a.src_id = r.flit.src_id;
      a.txn_id = r.flit.txn_id;
      a.opcode = r.flit.opcode;
      a.size = r.flit.size;
      a.addr = r.flit.addr;
      a.qos = r.flit.qos;
      a.part_id = r.flit.part_id;
      a.below_min = e.below_min;
      a.exp_comp_ack = r.flit.exp_comp_ack;
      a.excl = r.flit.excl;
      a.snoop_me = r.flit.snoop_me;
      a.stash_nid_valid = r.flit.stash_nid_valid;
      a.stash_nid = r.flit.stash_nid;
      a.stash_rn = rn_t'(r.flit.stash_nid - RN_BASE);
      a.stash_valid = (req_kind(r.flit.opcode) == KIND_STASH) && r.flit.stash_nid_valid &&
          (r.flit.stash_nid - RN_BASE < NUM_RN) && (r.flit.stash_nid != r.flit.src_id);
      if (r.alloc != a)
        fail($sformatf(
             "txn %0d from node %0h: alloc id %0d below_min %0d part %0d, expected id %0d below_min %0d part %0d (outcome %s)",
             r.flit.txn_id,
             r.flit.src_id,
             r.alloc.id,
             r.alloc.below_min,
             r.alloc.part_id,
             a.id,
             a.below_min,
             a.part_id,
             e.outcome.name()
             ));
    end
    if (r.err.valid != e.has_err)
      fail($sformatf("txn %0d: error event %0d, expected %0d", r.flit.txn_id, r.err.valid, e.has_err
           ));
    if (e.has_err && (r.err.code != e.err_code || r.err.src_id != r.flit.src_id ||
                      r.err.addr != r.flit.addr || r.err.txn_id != r.flit.txn_id))
      fail($sformatf("error event %p, expected code %s", r.err, e.err_code.name()));
    if (r.stat.retry != (e.outcome == OUT_RETRY) ||
        (r.stat.retry && int'(r.stat.retry_class) != int'(r.flit.qos[3:2])))
      fail($sformatf("retry statistic %p for outcome %s", r.stat, e.outcome.name()));
    if (e.has_rsp) expect_rsp.push_back('{grant: 0, grant_class: 0, flit: e.rsp});
    if (e.has_dat) expect_dat.push_back(e.dat);
  endtask

  task automatic match_rsp();
    while (expect_rsp.size() > 0 && arrived_rsp.size() > 0) begin
      rsp_expect_t e = expect_rsp.pop_front();
      rsp_flit_t   a = arrived_rsp.pop_front();
      if (!e.grant) begin
        if (a != e.flit) fail($sformatf("response %p, expected %p", a, e.flit));
      end else begin
        string message;
        rsp_flit_t shape;
        int rn = int'(a.tgt_id) - int'(RN_BASE);
        shape = '0;
        shape.qos = qos_t'({2'(e.grant_class), 2'b00});
        shape.tgt_id = a.tgt_id;
        shape.src_id = HOME_NID;
        shape.opcode = RSP_PCRD_GRANT;
        shape.pcrd_type = class_t'(e.grant_class);
        shape.part_id = a.part_id;
        if (a != shape) fail($sformatf("grant %p, expected the shape %p", a, shape));
        message = model.grant(e.grant_class, rn, int'(a.part_id));
        if (message != "") begin
          model.dump(e.grant_class);
          fail(message);
        end
        if (enforce_wait_limit && model.worst_wait > WAIT_LIMIT)
          fail($sformatf("a retry waited %0d grants of its class in one segment, above the limit of %0d",
                         model.worst_wait, WAIT_LIMIT));
        if (enforce_wait_limit && model.worst_other_takes > OTHER_TAKES_LIMIT)
          fail($sformatf("other classes took %0d IDs of a capped partition between two grants of a waiting class",
                         model.worst_other_takes));
        if (enforce_wait_limit && model.class_gap_excess != "") fail(model.class_gap_excess);
        grant_log_rn.push_back(rn);
        grant_log_part.push_back(int'(a.part_id));
        grant_log_class.push_back(e.grant_class);
        class_grants[e.grant_class]++;
      end
    end
    while (expect_dat.size() > 0 && arrived_dat.size() > 0) begin
      dat_send_t e = expect_dat.pop_front();
      dat_send_t a = arrived_dat.pop_front();
      if (a != e) fail($sformatf("error data %p, expected %p", a, e));
    end
  endtask

  task automatic score();
    while (pending.size() > 0 && pending[0].outputs_ready) begin
      if (!pending[0].head_done) begin
        while (quota_events.size() > 0 && quota_events[0].cycle <= pending[0].cycle) begin
          quota_event_t q = quota_events.pop_front();
          model.set_quotas(q.cycle, q.mins, q.maxes);
        end
        for (int p = 0; p < NUM_PART; p++) model.debt[p] = pending[0].debt[p];
        model.begin_cycle(pending[0].cycle);
        check_head(pending[0]);
        if (pending[0].stat.grant) begin
          grants_seen++;
          grant_cycles.push_back(pending[0].cycle);
          if (pending[0].cycle - last_retire_seen == 2) grants_two_after_retire++;
        end
        if (pending[0].stat.grant)
          expect_rsp.push_back('{grant: 1, grant_class: int'(pending[0].stat.grant_class),
                               flit: '0});
        pending[0].head_done = 1;
      end
      match_rsp();
      if (expect_rsp.size() > 0 && expect_rsp[$].grant) break;
      if (pending[0].retire) begin
        last_retire_seen = pending[0].cycle;
        retire_cycles.push_back(pending[0].cycle);
      end
      if (pending[0].retire) begin
        string message = model.retire(
            int'(pending[0].retire_info.id), int'(pending[0].retire_info.part_id)
        );
        if (message != "") fail(message);
      end
      model.end_cycle();
      void'(pending.pop_front());
    end
    match_rsp();
  endtask

  // Transmit channel: credits never overdrawn, each source in order, fair turns
  task automatic tx_sample();
    int source;
    if (tx_valid) begin
      if (tx_credits_out == 0) fail("flit sent without a link credit");
      tx_credits_out--;
      source = int'(tx_flit.tgt_id);
      if (source > 1 || int'(tx_flit.txn_id) != tx_expect[source])
        fail($sformatf(
             "source %0d flit %0d, expected %0d", source, tx_flit.txn_id, tx_expect[source]));
      tx_expect[source]++;
      tx_received++;
      if (source != tx_last_source) tx_alternations++;
      tx_last_source = source;
    end
    for (int k = 0; k < 2; k++) begin
      if (tx_src_ready[k]) begin
        if (!tx_src_valid[k]) fail("ready without valid");
        void'(tx_queue[k].pop_front());
      end
    end
  endtask

  // Credits spent in the cycle after a grant of the same requester, class and
  // partition, read from the ingress as a measure of the case, not as a result
  logic last_grant;
  rn_t last_grant_rn;
  class_t last_grant_class;
  part_t last_grant_part;

  always @(posedge clk) begin
    if (same_key_watch && last_grant && u_dut.accept_credit && (u_dut.head_rn_r == last_grant_rn) &&
        (u_dut.head_class_r == last_grant_class) && (u_dut.head_part_r == last_grant_part)) begin
      same_key_spends++;
    end
    last_grant <= u_dut.grant;
    last_grant_rn <= u_dut.grant_rn;
    last_grant_class <= u_dut.grant_class;
    last_grant_part <= u_dut.grant_part;
  end

  // Inputs are driven at the falling edge and outputs sampled shortly after
  always @(negedge clk) begin : driver
    if (running) begin
      cycle_rec_t r;
      cycle++;
      if (cycle - test_start > TEST_CYCLE_LIMIT) fail("watchdog expired");

      rxreq_valid = 1'b0;
      rxreq_flit  = '0;
      if (link_credits > 0 && send_queue.size() > 0) begin
        rxreq_valid = 1'b1;
        rxreq_flit  = send_queue.pop_front();
        link_credits--;
      end
      drive_retire();
      rsp_ready = urange(0, 99) < rsp_ready_percent;
      dat_ready = urange(0, 99) < dat_ready_percent;
      tx_lcrdv  = 1'b0;
      for (int k = 0; k < 2; k++) begin
        tx_src_valid[k] = tx_running && tx_queue[k].size() > 0;
        tx_src_flit[k]  = tx_src_valid[k] ? tx_queue[k][0] : '0;
      end
      if (tx_running && tx_credits_out < TX_CREDIT_MAX && urange(0, 99) < tx_credit_percent) begin
        tx_lcrdv = 1'b1;
        tx_credits_out++;
      end

      #2;
      if (rxreq_lcrdv) link_credits++;
      if (link_credits > RXREQ_CREDITS) fail("more link credits than the buffer holds");

      // Registered outputs describe the previous cycle
      if (pending.size() > 0 && !pending[$].outputs_ready) begin
        pending[$].outputs_ready = 1;
        pending[$].alloc_valid = alloc_valid;
        pending[$].alloc = alloc;
        pending[$].err = err;
        pending[$].stat = stat;
      end
      if (err.valid && err.code == ERR_RETRY_OVERFLOW) begin
        overflowed[int'(err.src_id)-int'(RN_BASE)][int'(err.txn_id)] = 1;
      end
      if (alloc_valid) tracker_alloc(alloc);

      r.cycle = cycle;
      r.pop = head_pop;
      r.flit = head;
      r.retire = retire_valid;
      r.retire_info = retire;
      r.outputs_ready = 0;
      r.alloc_valid = 0;
      r.alloc = '0;
      r.err = '0;
      r.stat = '0;
      r.head_done = 0;
      r.debt = debt;
      pending.push_back(r);

      if (rsp_valid && rsp_ready) begin
        arrived_rsp.push_back(rsp);
        if (rsp_opcodes.exists(int'(rsp.opcode))) rsp_opcodes[int'(rsp.opcode)]++;
        else rsp_opcodes[int'(rsp.opcode)] = 1;
        requester_rsp(rsp);
      end
      if (dat_valid && dat_ready) begin
        arrived_dat.push_back(dat);
        requester_dat(dat);
      end

      if (tx_running) tx_sample();

      score();
      generate_traffic();
    end
  end

  // Per-test setup
  task automatic start_test(string name);
    int mins [NUM_PART];
    int maxes[NUM_PART];
    test_name = name;
    running = 0;
    rst_n = 1'b0;
    credit_enable = 1'b0;
    rxreq_valid = 1'b0;
    rxreq_flit = '0;
    retire_valid = 1'b0;
    retire = '0;
    rsp_ready = 1'b1;
    dat_ready = 1'b1;
    cfg = '0;
    debt = '0;
    model = new(int'(SLICE), int'(RN_BASE), int'(HOME_NID));
    model.order_check = order_check;
    send_queue.delete();
    link_credits = 0;
    tx_running = 0;
    tx_lcrdv = 1'b0;
    for (int k = 0; k < 2; k++) begin
      tx_queue[k].delete();
      tx_expect[k] = 0;
      tx_src_valid[k] = 1'b0;
      tx_src_flit[k] = '0;
    end
    tx_credits_out = 0;
    tx_received = 0;
    tx_alternations = 0;
    tx_last_source = 0;
    for (int k = 0; k < NUM_RN * NUM_CLASS * NUM_PART; k++) begin
      retried[k/(NUM_CLASS*NUM_PART)][(k/NUM_PART)%NUM_CLASS][k%NUM_PART].delete();
    end
    for (int rn = 0; rn < NUM_RN; rn++) begin
      sent[rn].delete();
      overflowed[rn].delete();
      outstanding[rn] = 0;
      completed[rn] = 0;
      next_txn[rn] = urange(0, 4095);
      rn_active[rn] = 1;
      rn_limit[rn] = 4;
      rn_part[rn] = -1;
      rn_class[rn] = -1;
    end
    spare_credits = 0;
    issued = 0;
    issue_budget = 0;
    issue_percent = 20;
    return_percent = 0;
    malformed_spend = 0;
    malformed_spent = 0;
    rsp_ready_percent = 100;
    dat_ready_percent = 100;
    live.delete();
    retire_mode = RETIRE_LATENCY;
    latency_min = 10;
    latency_max = 40;
    retire_gap = 12;
    retire_gate = 1;
    last_retire = 0;
    retire_part_request = -1;
    for (int p = 0; p < NUM_PART; p++) part_latency[p] = 0;
    pending.delete();
    expect_rsp.delete();
    arrived_rsp.delete();
    expect_dat.delete();
    arrived_dat.delete();
    quota_events.delete();
    rsp_opcodes.delete();
    grant_log_rn.delete();
    grant_log_part.delete();
    grant_log_class.delete();
    grant_cycles.delete();
    retire_cycles.delete();
    for (int c = 0; c < NUM_CLASS; c++) class_grants[c] = 0;
    credits_seen = 0;
    last_retire_seen = -100;
    grants_two_after_retire = 0;
    grants_seen = 0;
    set_weights(1, 1, 1, 1, 0);
    for (int p = 0; p < NUM_PART; p++) begin
      mins[p]  = 0;
      maxes[p] = NUM_REQ_ID;
    end
    for (int p = 0; p < NUM_PART; p++) begin
      cfg.quota_min[p] = '0;
      cfg.quota_max[p] = ID_W'(NUM_REQ_ID);
    end

    // Reset, with no credit and no output while it is asserted
    repeat (5) begin
      @(posedge clk);
      #1;
      if (rxreq_lcrdv || alloc_valid || rsp_valid || dat_valid || err.valid)
        fail("output active during reset");
    end
    @(negedge clk);
    rst_n = 1'b1;
    cycle = 0;
    test_start = 0;
    running = 1;
    model.set_quotas(-10, mins, maxes);
    model.begin_cycle(0);
    repeat (INIT_CYCLES) begin
      @(negedge clk);
      #3;
      if (link_credits != 0) fail("link credit returned before credits were enabled");
    end
    @(negedge clk);
    credit_enable = 1'b1;
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  function automatic int total_outstanding();
    int n = 0;
    for (int rn = 0; rn < NUM_RN; rn++) n += outstanding[rn];
    return n;
  endfunction

  // Let everything in flight finish and check nothing is left over
  task automatic drain();
    int guard = 0;
    retire_gate = 1;
    while (issued < issue_budget || total_outstanding() > 0 || send_queue.size() > 0 || live.size() > 0 ||
           pending.size() > 2 || expect_rsp.size() > 0 || expect_dat.size() > 0) begin
      @(negedge clk);
      guard++;
      if (guard > 200000) begin
        for (int rn = 0; rn < NUM_RN; rn++) begin
          if (outstanding[rn] != 0)
            $display("  rn %0d outstanding %0d sent %0d", rn, outstanding[rn], sent[rn].size());
        end
        fail($sformatf(
             "drain stuck: outstanding %0d live %0d pending %0d expected %0d waiting %0d queued %0d credits %0d sent0 %0d",
             total_outstanding(),
             live.size(),
             pending.size(),
             expect_rsp.size(),
             model.waiting_total(),
             send_queue.size(),
             link_credits,
             sent[0].size()
             ));
      end
    end
    wait_cycles(8);
    if (arrived_rsp.size() != 0 || arrived_dat.size() != 0) fail("unexpected responses left over");
    if (model.free_count() != NUM_REQ_ID) fail("model holds IDs after the drain");
  endtask

  task automatic end_test(string detail);
    string how;
    running = 0;
    how = "in order";
    if (!order_check) how = "for legality";
    model.close_segments();
    if (enforce_wait_limit && model.worst_wait > WAIT_LIMIT)
      fail($sformatf("a retry waited %0d grants of its class in one segment, above the limit of %0d",
                     model.worst_wait, WAIT_LIMIT));
    if (enforce_wait_limit && model.worst_other_takes > OTHER_TAKES_LIMIT)
      fail($sformatf("other classes took %0d IDs of a capped partition between two grants of a waiting class",
                     model.worst_other_takes));
    $display("%s: passed (%0d grants, %0d checked %s, worst segment %0d over %0d segments: %0d not held back, %0d held back, %0d held by the oldest retry; charged-retry wait %0d, IDs taken by other classes %0d, other-class grants %0d to a class with an offer and %0d to a retry)%s",
             test_name, model.grants, model.strict_grants, how,
             model.worst_wait, model.segments, model.worst_free_wait, model.worst_held_wait,
             model.worst_hold_wait, model.worst_retry_wait, model.worst_other_takes,
             model.worst_offered_gap, model.worst_class_gap, detail);
    passed++;
  endtask

  task automatic require_hit(string what, int at_least);
    if (model.hit_count(what) < at_least) begin
      foreach (model.hits[k]) $display("  %s %0d", k, model.hits[k]);
    end
    if (model.hit_count(what) < at_least)
      fail($sformatf(
           "case %s seen %0d times, expected at least %0d", what, model.hit_count(what), at_least));
  endtask

  `include "tb_ingress_cases.svh"

  initial begin
    string only;
    string names[$];
    int check_order;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", only)) only = "";
    if ($value$plusargs("order_check=%d", check_order)) order_check = check_order != 0;
    else order_check = 1;
    running = 0;
    passed = 0;
    failed = 0;
    names = '{
        "ingress_link_credits",
        "ingress_link_tx",
        "ingress_quota",
        "ingress_quota_rewrite",
        "ingress_credit_order",
        "ingress_class_aging",
        "ingress_class_age_one",
        "ingress_class_age_two",
        "ingress_capped_partition",
        "ingress_capped_rotation",
        "ingress_lone_requester",
        "ingress_reset_first_grant",
        "ingress_mixed_partition_retry",
        "ingress_starvation_partitions",
        "ingress_rare_window",
        "ingress_capped_one_at_a_time",
        "ingress_flood_miniature",
        "ingress_two_classes_held",
        "ingress_rare_partition_oldest",
        "ingress_debt_first_in_order",
        "ingress_new_request_after_retire",
        "ingress_credit_same_key",
        "ingress_pool_race",
        "ingress_max_lowered",
        "ingress_pcrd_return",
        "ingress_malformed",
        "ingress_random"
    };
    foreach (names[i]) begin
      if (only == "" || only == names[i]) run_case(names[i]);
    end
    if (passed == 0) $fatal(1, "tb_ingress: no test named %s", only);
    $display("tb_ingress: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

// Requester with a seven-state cache

localparam req_op_e STASH_OP[3] = '{REQ_STASH_ONCE_SHARED, REQ_STASH_ONCE_UNIQUE, REQ_WRITE_UNIQUE_FULL_STASH};
// The requester tells the reference model the SnoopMe bit of each atomic it sends
import "DPI-C" function int cm_rn_snoop_me(int rn, int txn, int snoop_me);
import "DPI-C" function int cm_snoop_error_ok(int id, int rn, int state, int kind);

class tb_rn;
  int idx;
  node_t nid;
  tb_mesh mesh;
  tb_traffic tr;
  tb_env env;

  typedef struct packed {
    int st;
    line_data_t data;
    logic [63:0] mask;
  } cline_t;
  cline_t cache[line_t];

  // Phases of an outstanding request
  localparam int PH_SENT = 0;
  localparam int PH_RETRIED = 1;

  typedef struct packed {
    req_flit_t req;
    int phase;
    int beats;
    line_data_t data;
    resp_e resp;
    logic [1:0][1:0] beat_err;
    txn_t dbid;
    node_t home;
    bit raw;
    bit got_dbid;
    logic [63:0] wmask;
    line_data_t wdata;
    bit data_sent;
    logic [1:0] operand_err;
    resperr_e operand_code;
  } ot_t;
  ot_t ot[int];
  int busy[line_t];
  int retry_queue[$];
  int next_txn;
  int out_per_class[NUM_CLASS];
  int excl_out;

  // Directed work
  localparam int CMD_REQ = 0;
  localparam int CMD_STORE = 1;
  localparam int CMD_DROP = 2;
  localparam int CMD_TO_UCE = 3;
  localparam int CMD_RAW = 4;
  localparam int CMD_WAIT = 5;
  localparam int CMD_DELAY = 6;
  localparam int CMD_FLUSH = 7;

  typedef struct packed {
    int kind;
    req_op_e op;
    line_t line;
    pa_t addr;
    int size;
    int cls;
    int part;
    logic [63:0] mask;
    req_flit_t raw;
    int cycles;
    bit excl;
    bit stash_valid;
    node_t stash_nid;
    line_data_t data;
    bit use_data;
  } cmd_t;
  cmd_t cmds[$];
  longint delay_until;

  // Malformed requests to send on the next grants, carrying their credit
  req_flit_t hijack[$];

  // Set to send requests beyond the retry limit, for the error path
  bit break_retry_rule;

  // Errors on the next snoop answer for a line: DERR on the marked data beats, NDERR on a response
  logic [1:0] snoop_err_beats[line_t];

  // Errors armed for the snoop answer after that one
  logic [1:0] second_snoop_err_beats[line_t];

  // A dirty holder forwards SC on the next forwarding snoop of a line and also passes its dirty
  // line to the home (SnpRespDataFwded SC_PD), keeping SC
  bit fwd_pass_dirty[line_t];

  // A full holder answers the next forwarding snoop of a line without forwarding. It returns the
  // whole line in SnpRespData and keeps SC (SC_PD when the line was dirty).
  bit fwd_decline[line_t];

  // A full-line store right after the next snoop answer of a line that leaves a UC copy
  bit store_after_snoop[line_t];

  // The same for a copy left UC, which first gives up its data (UCE) and then stores the given
  // bytes, so that it holds UDP
  logic [63:0] partial_store_after_snoop[line_t];

  // Cycles that write data and snoop answers are held back, so either can reach the home first
  int wr_data_delay = 0;
  int snp_resp_delay = 0;

  // DERR on beat 0 of the next write's data
  bit wr_data_err = 0;

  // A WriteDataCancel ahead of the given beat of the next write's or copyback's data (0 or 1,
  // -1 for none). It carries that beat's DataID, BE 0 and the inverted bytes, and the beats
  // after it wait wr_cancel_gap cycles.
  int wr_cancel_slot = -1;
  int wr_cancel_gap = 12;

  // DBID of the latest DBIDResp or CompDBIDResp
  txn_t last_dbid;

  // Errors on the operand beats of the next atomic, and the RespErr they carry
  logic [1:0] operand_err_beats = '0;
  resperr_e operand_err_code = RESPERR_DERR;

  // SnoopMe on the next atomic even without a copy of the line
  bit snoop_me_next = 0;

  // A stray beat beside the next atomic's operand: from another node, a second DataID 0, or
  // DataID 2 or 3. It carries random data and the given RespErr.
  localparam int EXTRA_NONE = 0;
  localparam int EXTRA_OTHER_NODE = 1;
  localparam int EXTRA_REPEAT = 2;
  localparam int EXTRA_DATAID_2 = 3;
  localparam int EXTRA_DATAID_3 = 4;
  int operand_extra = EXTRA_NONE;
  node_t operand_extra_src;
  resperr_e operand_extra_err = RESPERR_OK;

  // A stray beat in the next snoop answer with data for a line, sent ahead of the answer's
  // beat given by the slot: DataID 0 again from this requester, or DataID 0 from another node.
  // It carries the inverted line and the given RespErr.
  localparam int STRAY_SNP_REPEAT = 1;
  localparam int STRAY_SNP_OTHER_NODE = 2;
  int snoop_stray[line_t];
  int snoop_stray_slot = 1;
  node_t snoop_stray_src;
  resperr_e snoop_stray_err = RESPERR_OK;
  longint snoop_strays;

  // Random errors in snoop answers and in write data, where the reference model predicts them
  int snoop_err_percent = 0;
  int wr_err_percent = 0;
  longint snoop_errs;
  longint wr_errs;

  // Atomic results: the old value of every load, swap and compare (target bytes from bit 0)
  // and the RespErr of the last completion
  logic [127:0] atomic_old[$];
  resperr_e last_atomic_err;
  longint atomics_done;

  // CompAcks of reads held back while hold_acks is set, for the test to send
  bit hold_acks;
  rsp_flit_t acks_held[$];

  // Comp of every raw request, by TxnID
  rsp_flit_t raw_comp[int];

  // Cycle in which the latest request was sent
  longint last_issue_cycle;
  typedef struct {
    longint t;
    bit is_dat;
    dat_flit_t d;
    rsp_flit_t r;
  } held_t;
  held_t held[$];

  // Line of the last exclusive read, for the exclusive store that follows it
  line_t excl_line;
  bit excl_pending;
  bit excl_no_snp;

  // Outcome of exclusive stores
  resperr_e last_excl;
  longint excl_pass;
  longint excl_fail;

  // Requests issued by opcode, CleanUniques that found their copy gone, and snoops that met
  // an outstanding copyback
  longint issued[req_op_e];
  longint cu_from_i;
  longint copyback_crossed;

  // Clean lines received with DERR and dropped
  longint derr_dropped;

  // Stash target: pulls in flight by home ID, and the line each one fills
  typedef struct packed {
    line_t line;
    logic [1:0] beats;
    line_data_t data;
    resp_e resp;
    logic [1:0][1:0] beat_err;
    node_t home;
    qos_t qos;
  } pull_t;
  pull_t pulls[int];
  int pull_line[line_t];

  // Stash knobs: share of random actions on unheld lines that stash, share of stashes sent to
  // a target that is not valid, and share of stash snoops declined when nothing forces it
  int stash_percent = 0;
  int stash_bad_target_percent = 10;
  int stash_decline_percent = 0;
  longint stash_pulled;
  longint stash_declined;
  longint stash_from_home;
  longint stash_from_sub;
  longint stash_from_peer;

  // Statistics
  longint done_count;
  longint done_part[NUM_PART];
  longint reads_done;
  longint grants_returned;
  bit count_enable = 1;

  function new(int idx, tb_mesh mesh, tb_env env);
    this.idx = idx;
    this.nid = RN_BASE + node_t'(idx);
    this.mesh = mesh;
    this.env = env;
    tr = new();
  endfunction

  function void reset();
    cache.delete();
    ot.delete();
    busy.delete();
    retry_queue.delete();
    cmds.delete();
    hijack.delete();
    snoop_err_beats.delete();
    second_snoop_err_beats.delete();
    fwd_pass_dirty.delete();
    fwd_decline.delete();
    store_after_snoop.delete();
    partial_store_after_snoop.delete();
    held.delete();
    issued.delete();
    pulls.delete();
    pull_line.delete();
    stash_pulled = 0;
    stash_declined = 0;
    stash_from_home = 0;
    stash_from_sub = 0;
    stash_from_peer = 0;
    excl_pending = 0;
    excl_out = 0;
    operand_err_beats = '0;
    snoop_me_next = 0;
    operand_extra = EXTRA_NONE;
    wr_cancel_slot = -1;
    snoop_stray.delete();
    snoop_errs = 0;
    wr_errs = 0;
    atomic_old.delete();
    atomics_done = 0;
    excl_pass = 0;
    excl_fail = 0;
    break_retry_rule = 0;
    hold_acks = 0;
    acks_held.delete();
    raw_comp.delete();
    tb_retry_check::reset_rn(idx);
    for (int c = 0; c < NUM_CLASS; c++) out_per_class[c] = 0;
    next_txn = idx * 64;
    delay_until = 0;
  endfunction

  function void clear_stats();
    done_count = 0;
    reads_done = 0;
    grants_returned = 0;
    for (int p = 0; p < NUM_PART; p++) done_part[p] = 0;
  endfunction

  function bit idle();
    return ot.size() == 0 && cmds.size() == 0 && held.size() == 0 && pulls.size() == 0 &&
           (!tr.enable || tr.budget == 0);
  endfunction

  function int state(line_t line);
    if (!cache.exists(line)) return ST_I;
    return cache[line].st;
  endfunction

  // Change a line's state and tell the model, which checks single writer and inclusion
  function void set_state(line_t line, int st, line_data_t data, logic [63:0] mask);
    if (st == ST_I) begin
      if (cache.exists(line)) cache.delete(line);
    end else begin
      cline_t c;
      c.st = st;
      c.data = data;
      c.mask = mask;
      cache[line] = c;
    end
    tb_ctx::model(cm_rn_state(idx, longint'(line), st, longint'(mask)));
  endfunction

  function int alloc_txn();
    do begin
      next_txn = (next_txn + 1) % 4095;
    end while (ot.exists(next_txn));
    return next_txn;
  endfunction

  function req_flit_t make_req(req_op_e op, pa_t addr, int size, int cls, int part);
    req_flit_t f;
    f = '0;
    f.qos = qos_t'({cls[1:0], 2'(tb_rng::below(4))});
    f.tgt_id = HOME_NID;
    f.src_id = nid;
    f.txn_id = txn_t'(alloc_txn());
    f.opcode = op;
    f.size = size_t'(size);
    f.addr = addr;
    f.part_id = part_t'(part);
    f.allow_retry = 1'b1;
    f.pcrd_type = '0;
    f.exp_comp_ack = req_kind(op) == KIND_READ || op == REQ_CLEAN_UNIQUE || op == REQ_MAKE_UNIQUE;
    f.return_resp = RESP_I;
    return f;
  endfunction

  function void send(ot_t o);
    if (o.req.allow_retry && !o.raw)
      tb_retry_check::sent(idx, int'(o.req.txn_id), qos_class(o.req.qos), int'(o.req.part_id));
    mesh.send_req(o.req);
  endfunction

  function void issue(req_op_e op, pa_t addr, int size, int cls, int part, bit excl = 0,
                     logic [63:0] mask = '1, bit stash_valid = 0, node_t stash_nid = '0,
                     line_data_t data = '0, bit use_data = 0);
    ot_t o;
    line_t line = pa_line(addr);
    o = '0;
    o.req = make_req(op, addr, size, cls, part);
    o.req.excl = excl;
    o.req.stash_nid_valid = stash_valid;
    o.req.stash_nid = stash_nid;
    o.phase = PH_SENT;
    if (req_kind(op) == KIND_WRITE || op == REQ_WRITE_UNIQUE_FULL_STASH) begin
      o.wmask = (op inside {REQ_WRITE_UNIQUE_FULL, REQ_WRITE_NO_SNP_FULL, REQ_WRITE_UNIQUE_FULL_STASH}) ? '1 :
                mask & size_window(addr, size);
      o.wdata = {tb_rng::data256(), tb_rng::data256()};
    end

    // Operand at its own lanes, BE on the window; bytes outside it are noise the home ignores
    if (req_kind(op) == KIND_ATOMIC) begin
      logic [63:0] window = size_window(addr, size);
      o.wmask = mask & window;
      o.wdata = {tb_rng::data256(), tb_rng::data256()};
      if (use_data)
        for (int b = 0; b < 64; b++) if (window[b]) o.wdata[b*8+:8] = data[b*8+:8];
      o.req.snoop_me = state(line) != ST_I || snoop_me_next;
      snoop_me_next = 0;
      o.operand_err = operand_err_beats;
      o.operand_code = operand_err_code;
      operand_err_beats = '0;
      if (o.operand_err == 0 && wr_err_percent > 0 && tb_rng::chance(wr_err_percent)) begin
        o.operand_err = 2'(tb_rng::range(1, 3));
        o.operand_code = tb_rng::chance(50) ? RESPERR_DERR : RESPERR_NDERR;
        wr_errs++;
      end
      tb_ctx::model(cm_rn_snoop_me(idx, int'(o.req.txn_id), int'(o.req.snoop_me)));
    end
    if (op inside {REQ_CLEAN_INVALID, REQ_MAKE_INVALID, REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL,
                   REQ_WRITE_UNIQUE_FULL_STASH})
      `TB_ASSERT($sformatf("requester %0d sends %s for line %h holding no copy", idx, op.name(), line),
                 state(line) == ST_I)
    if (op == REQ_CLEAN_UNIQUE)
      `TB_ASSERT($sformatf("requester %0d sends CleanUnique for line %h from SC or SD", idx, line),
                 state(line) inside {ST_SC, ST_SD})
    if (op == REQ_CLEAN_SHARED)
      `TB_ASSERT($sformatf("requester %0d sends CleanShared for line %h without a dirty copy", idx, line),
                 !(state(line) inside {ST_UD, ST_SD, ST_UDP}))
    // An exclusive store keeps good data, because its monitor outcome is decided apart from it
    if ((req_kind(op) == KIND_WRITE || op == REQ_WRITE_UNIQUE_FULL_STASH) && !excl && wr_err_percent > 0 &&
        tb_rng::chance(wr_err_percent)) begin
      o.operand_err = 2'(tb_rng::range(1, 3));
      o.operand_code = RESPERR_DERR;
      wr_errs++;
    end
    ot[int'(o.req.txn_id)] = o;
    busy[line] = int'(o.req.txn_id);
    out_per_class[cls]++;
    if (excl) excl_out++;
    if (!issued.exists(op)) issued[op] = 0;
    issued[op]++;
    if (op == REQ_EVICT) set_state(line, ST_I, '0, '0);
    last_issue_cycle = tb_ctx::cycle;
    send(o);
  endfunction

  function void issue_raw(req_flit_t f);
    ot_t o;
    o = '0;
    f.txn_id = txn_t'(alloc_txn());
    f.src_id = nid;
    o.req = f;
    o.raw = 1;
    ot[int'(f.txn_id)] = o;
    send(o);
  endfunction

  // Bytes of the line that a request of this size and address may write
  function logic [63:0] size_window(pa_t addr, int size);
    logic [63:0] w;
    if (size >= 6) return '1;
    w = (64'h1 << (1 << size)) - 1;
    return w << (addr[5:0] & ~((1 << size) - 1));
  endfunction

  function void finish(int txn);
    ot_t o = ot[txn];
    int cls = qos_class(o.req.qos);
    if (!o.raw) begin
      busy.delete(pa_line(o.req.addr));
      out_per_class[cls]--;
      if (o.req.excl) excl_out--;
      if (count_enable) begin
        done_count++;
        done_part[o.req.part_id]++;
        if (req_kind(o.req.opcode) == KIND_READ) reads_done++;
      end
      if (tr.budget > 0 && cmds.size() == 0) tr.budget--;
    end
    ot.delete(txn);
  endfunction

  // Local stores: full lines in UC or UD, partial bytes in UCE or UDP
  function void store(line_t line, logic [63:0] mask);
    cline_t c = cache[line];
    line_data_t d;
    int next;
    d = {tb_rng::data256(), tb_rng::data256()};
    if (c.st == ST_UC || c.st == ST_UD) begin
      for (int b = 0; b < 64; b++) if (mask[b]) c.data[b*8+:8] = d[b*8+:8];
      c.mask = '1;
      next = ST_UD;
    end else begin
      for (int b = 0; b < 64; b++) if (mask[b]) c.data[b*8+:8] = d[b*8+:8];
      c.mask |= mask;
      next = (c.mask == '1) ? ST_UD : ST_UDP;
    end
    tb_ctx::model(cm_rn_store(idx, longint'(line), d[255:0], d[511:256], longint'(mask)));
    set_state(line, next, c.data, c.mask);
  endfunction

  function logic [63:0] random_mask();
    logic [63:0] m;
    m = tb_rng::next();
    if (m == 0) m = 64'h1;
    return m;
  endfunction

  // Pick and issue one request or local action for a random line
  localparam int ACTIONS = 23;

  // Weight of an action whose request class the release builds
  function int built_weight(req_op_e op, int weight);
    return req_supported(op) ? weight : 0;
  endfunction

  function void random_action();
    longint unsigned k;
    line_t line;
    int st, cls, part, total, pick;
    int w[ACTIONS];
    bit excl_free;
    bit no_snp = 0;
    if (tr.budget == 0) return;
    if (ot.size() >= tr.max_out) return;
    if (tr.issue_percent < 100 && !tb_rng::chance(tr.issue_percent)) return;
    cls = tr.pick_class();
    part = tr.pick_part();
    if (out_per_class[cls] >= tr.max_per_class) return;
    if (!retry_room(cls)) return;

    // One exclusive at a time, so that the monitor sees them in issue order
    excl_free = excl_out == 0;
    w = '{default: 0};

    // An exclusive read is mostly followed by its exclusive store
    if (excl_pending && excl_free && !busy.exists(excl_line) && tb_rng::chance(tr.excl_store_percent)) begin
      pa_t pa = {excl_line, 6'b0};
      excl_pending = 0;
      if (excl_no_snp) begin
        if (req_supported(REQ_WRITE_NO_SNP_FULL))
          issue(tb_rng::chance(50) ? REQ_WRITE_NO_SNP_FULL : REQ_WRITE_NO_SNP_PTL, pa, 6, cls, part, 1, random_mask());
        return;
      end
      if (state(excl_line) inside {ST_SC, ST_SD} && req_supported(REQ_CLEAN_UNIQUE)) begin
        issue(REQ_CLEAN_UNIQUE, pa, 6, cls, part, 1);
        return;
      end
    end

    if (tr.fresh) begin
      k = env.fresh_k();
      line = k_line(k);
      w[0] = tr.w_read_no_snp;
      w[1] = tr.w_read_once;
      w[2] = tr.w_read_clean;
      w[3] = tr.w_read_not_shared_dirty;
      w[4] = tr.w_read_shared;
      w[5] = tr.w_read_unique;
    end else if (tr.w_no_snp_pool != 0 && tb_rng::below(100) < tr.w_no_snp_pool) begin
      // Lines no cache holds, for ReadNoSnp and WriteNoSnp only
      k = tr.no_snp_base + tb_rng::below(tr.no_snp_size);
      line = k_line(k);
      if (busy.exists(line)) return;
      w[22] = built_weight(REQ_WRITE_NO_SNP_FULL, 1);
      w[0] = 1;
      no_snp = 1;
    end else begin
      k = tr.pick_k();
      line = k_line(k);
      // Lines already held, so that stores, copybacks and upgrades come up often
      if (tr.own_line_percent > 0 && cache.size() != 0 && tb_rng::chance(tr.own_line_percent)) begin
        int pick_own = tb_rng::below(cache.size());
        foreach (cache[l]) begin
          if (pick_own == 0) begin
            line = l;
            break;
          end
          pick_own--;
        end
      end
      if (busy.exists(line) || pull_line.exists(line)) return;
      st = state(line);
      if (stash_percent != 0 && st == ST_I && tb_rng::chance(stash_percent)) begin
        random_stash(line, cls, part);
        return;
      end
      case (st)
        ST_I: begin
          w[0] = tr.w_read_no_snp;
          w[1] = tr.w_read_once;
          w[2] = tr.w_read_clean;
          w[3] = tr.w_read_not_shared_dirty;
          w[4] = tr.w_read_shared;
          w[5] = tr.w_read_unique;
          w[15] = built_weight(REQ_MAKE_UNIQUE, tr.w_make_unique);
          w[16] = built_weight(REQ_CLEAN_SHARED, tr.w_clean_shared);
          w[17] = built_weight(REQ_CLEAN_INVALID, tr.w_clean_invalid);
          w[18] = built_weight(REQ_MAKE_INVALID, tr.w_make_invalid);
          w[19] = built_weight(REQ_WRITE_UNIQUE_FULL, tr.w_write_unique);
          w[20] = built_weight(REQ_WRITE_UNIQUE_PTL, tr.w_write_unique);
          if (excl_free) w[21] = tr.w_excl_read;
        end
        ST_SC: begin
          w[6] = tr.w_upgrade;
          w[7] = tr.w_evict;
          w[11] = tr.w_drop;
          w[13] = built_weight(REQ_CLEAN_UNIQUE, tr.w_clean_unique);
          if (excl_free) w[14] = built_weight(REQ_CLEAN_UNIQUE, tr.w_clean_unique_excl);
          w[15] = built_weight(REQ_MAKE_UNIQUE, tr.w_make_unique);
          w[16] = built_weight(REQ_CLEAN_SHARED, tr.w_clean_shared);
        end
        ST_UC: begin
          w[7] = tr.w_evict;
          w[10] = tr.w_store;
          w[11] = tr.w_drop;
          w[12] = tr.w_to_uce;
          w[16] = built_weight(REQ_CLEAN_SHARED, tr.w_clean_shared);
        end
        ST_UD: begin
          w[8] = tr.w_write_back;
          w[9] = tr.w_write_clean;
          w[10] = tr.w_store;
        end
        ST_SD: begin
          w[8] = tr.w_write_back;
          w[9] = tr.w_write_clean;
          w[13] = built_weight(REQ_CLEAN_UNIQUE, tr.w_clean_unique);
          if (excl_free) w[14] = built_weight(REQ_CLEAN_UNIQUE, tr.w_clean_unique_excl);
        end
        ST_UCE: begin
          w[7] = tr.w_evict;
          w[10] = tr.w_store;
          w[11] = tr.w_drop;
          w[16] = built_weight(REQ_CLEAN_SHARED, tr.w_clean_shared);
        end
        ST_UDP: begin
          w[8] = tr.w_write_back;
          w[10] = tr.w_store;
        end
        default: ;
      endcase
    end

    if (!tr.fresh && !no_snp && random_atomic(line, cls, part)) return;

    total = 0;
    foreach (w[i]) total += w[i];
    if (total == 0) return;
    pick = tb_rng::below(total);
    for (int i = 0; i < ACTIONS; i++) begin
      if (pick < w[i]) begin
        act(i, line, cls, part, excl_free, no_snp);
        return;
      end
      pick -= w[i];
    end
  endfunction

  // A far atomic of any opcode, size and offset, with SnoopMe where this cache holds the line
  function bit random_atomic(line_t line, int cls, int part);
    req_op_e op;
    int size;
    pa_t pa;
    if (tr.atomic_percent == 0 || !req_supported(REQ_ATOMIC_LOAD_ADD) || !tb_rng::chance(tr.atomic_percent))
      return 0;
    op = req_op_e'(REQ_ATOMIC_STORE_ADD + tb_rng::below(18));
    size = op == REQ_ATOMIC_COMPARE ? tb_rng::range(1, 5) : tb_rng::below(4);
    pa = {line, 6'b0} | pa_t'(tb_rng::below(64) & ~((1 << size) - 1));
    issue(op, pa, size, cls, part);
    return 1;
  endfunction

  function void act(int action, line_t line, int cls, int part, bit excl_free = 0, bit no_snp = 0);
    pa_t pa = {line, 6'b0};
    int st = state(line);
    int size;
    bit excl;
    case (action)
      0, 1: begin
        size = 6;
        if (tb_rng::chance(tr.small_read_percent)) begin
          size = tb_rng::below(7);
          pa = pa | pa_t'(tb_rng::below(64) & ~((1 << size) - 1));
        end
        excl = action == 0 && no_snp && excl_free && tr.excl_percent > 0 && tb_rng::chance(tr.excl_percent);
        issue(action == 0 ? REQ_READ_NO_SNP : REQ_READ_ONCE, pa, size, cls, part, excl);
      end
      2: issue(REQ_READ_CLEAN, pa, 6, cls, part);
      3: issue(REQ_READ_NOT_SHARED_DIRTY, pa, 6, cls, part);
      4: issue(REQ_READ_SHARED, pa, 6, cls, part);
      5, 6: issue(REQ_READ_UNIQUE, pa, 6, cls, part);
      7: issue(REQ_EVICT, pa, 6, cls, part);
      8: issue(st == ST_UDP ? REQ_WRITE_BACK_PTL : REQ_WRITE_BACK_FULL, pa, 6, cls, part);
      9: issue(REQ_WRITE_CLEAN_FULL, pa, 6, cls, part);
      10: store(line, (st == ST_UCE || st == ST_UDP || tb_rng::chance(50)) ? random_mask() : '1);
      11: set_state(line, ST_I, '0, '0);
      12: set_state(line, ST_UCE, '0, '0);
      13: issue(REQ_CLEAN_UNIQUE, pa, 6, cls, part);
      14: issue(REQ_CLEAN_UNIQUE, pa, 6, cls, part, 1);
      15: issue(REQ_MAKE_UNIQUE, pa, 6, cls, part);
      16: issue(REQ_CLEAN_SHARED, pa, 6, cls, part);
      17: issue(REQ_CLEAN_INVALID, pa, 6, cls, part);
      18: issue(REQ_MAKE_INVALID, pa, 6, cls, part);
      19: issue(REQ_WRITE_UNIQUE_FULL, pa, 6, cls, part);
      20, 22: begin
        req_op_e op = action == 20 ? REQ_WRITE_UNIQUE_PTL : tb_rng::chance(50) ? REQ_WRITE_NO_SNP_FULL : REQ_WRITE_NO_SNP_PTL;
        logic [63:0] mask = random_mask();
        size = 6;
        if (op != REQ_WRITE_NO_SNP_FULL && tb_rng::chance(tr.small_read_percent)) begin
          size = tb_rng::below(6);
          pa = pa | pa_t'(tb_rng::below(64) & ~((1 << size) - 1));
          mask = size_window(pa, size);
        end
        excl = action == 22 && excl_free && tb_rng::chance(tr.excl_percent);
        issue(op, pa, size, cls, part, excl, mask);
      end
      21: begin
        req_op_e reads[3] = '{REQ_READ_SHARED, REQ_READ_CLEAN, REQ_READ_NOT_SHARED_DIRTY};
        issue(reads[tb_rng::below(3)], pa, 6, cls, part, 1);
      end
      default: ;
    endcase
  endfunction

  // Directed work runs in order; a request waits for its line and a class slot
  function void run_cmd();
    cmd_t c = cmds[0];
    int st;
    case (c.kind)
      CMD_REQ: begin
        if (busy.exists(c.line) || pull_line.exists(c.line)) return;
        if (out_per_class[c.cls] >= tr.max_per_class) return;
        if (!retry_room(c.cls)) return;
        issue(c.op, c.addr, c.size, c.cls, c.part, c.excl, c.mask, c.stash_valid, c.stash_nid, c.data,
              c.use_data);
      end
      CMD_STORE: begin
        if (busy.exists(c.line)) return;
        st = state(c.line);
        if (st == ST_I || st == ST_SC || st == ST_SD)
          tb_ctx::fail($sformatf("directed store by requester %0d to line %h in state %s", idx, c.line,
                                 state_name(st)));
        store(c.line, c.mask);
      end
      CMD_DROP: begin
        if (busy.exists(c.line)) return;
        set_state(c.line, ST_I, '0, '0);
      end
      CMD_TO_UCE: begin
        if (busy.exists(c.line)) return;
        `TB_ASSERT($sformatf("requester %0d holds line %h in UC before UCE", idx, c.line),
                   state(c.line) == ST_UC)
        set_state(c.line, ST_UCE, '0, '0);
      end
      CMD_RAW: begin
        if (c.raw.allow_retry && !retry_room(qos_class(c.raw.qos))) return;
        issue_raw(c.raw);
      end
      CMD_WAIT: if (ot.size() != 0) return;
      CMD_FLUSH: if (!flush_step(c.line)) return;
      CMD_DELAY: begin
        if (delay_until == 0) begin
          delay_until = tb_ctx::cycle + c.cycles;
          return;
        end
        if (tb_ctx::cycle < delay_until) return;
        delay_until = 0;
      end
      default: ;
    endcase
    void'(cmds.pop_front());
  endfunction

  function void send_later(bit is_dat, dat_flit_t d, rsp_flit_t r, int delay);
    held_t h;
    if (delay == 0) begin
      if (is_dat) mesh.send_dat(d);
      else mesh.send_rsp(r);
      return;
    end
    h.t = tb_ctx::cycle + delay;
    h.is_dat = is_dat;
    h.d = d;
    h.r = r;
    held.push_back(h);
  endfunction

  function void step();
    while (held.size() != 0 && held[0].t <= tb_ctx::cycle) begin
      held_t h = held.pop_front();
      if (h.is_dat) mesh.send_dat(h.d);
      else mesh.send_rsp(h.r);
    end
    if (cmds.size() != 0) run_cmd();
    else if (tr.enable) random_action();
  endfunction

  // Directed helpers
  function void cmd_req(req_op_e op, longint unsigned k, int cls = 0, int part = 0, int size = 6, int offset = 0,
                       bit excl = 0, logic [63:0] mask = '1, line_data_t data = '0, bit use_data = 0);
    cmd_t c;
    c = '0;
    c.kind = CMD_REQ;
    c.op = op;
    c.line = k_line(k);
    c.addr = line_pa(k) | pa_t'(offset);
    c.size = size;
    c.cls = cls;
    c.part = part;
    c.excl = excl;
    c.mask = mask;
    c.data = data;
    c.use_data = use_data;
    cmds.push_back(c);
  endfunction

  function void cmd_simple(int kind, longint unsigned k, logic [63:0] mask = '1, int cycles = 0);
    cmd_t c;
    c = '0;
    c.kind = kind;
    c.line = k_line(k);
    c.mask = mask;
    c.cycles = cycles;
    cmds.push_back(c);
  endfunction

  // Cache flush: every line held now is written back or dropped, and the flush ends when the
  // requests it sent have completed. Random traffic waits behind it.
  function void cmd_flush_all();
    cmd_t c;
    c = '0;
    c.kind = CMD_FLUSH;
    foreach (cache[line]) begin
      c.line = line;
      cmds.push_back(c);
    end
    c.kind = CMD_WAIT;
    cmds.push_back(c);
  endfunction

  // The line's state is taken when its turn comes, since snoops may have changed it
  function bit flush_step(line_t line);
    int st;
    if (busy.exists(line) || pull_line.exists(line)) return 0;
    st = state(line);
    if (st inside {ST_UD, ST_SD, ST_UDP}) begin
      if (out_per_class[0] >= tr.max_per_class || !retry_room(0)) return 0;
      issue(st == ST_UDP ? REQ_WRITE_BACK_PTL : REQ_WRITE_BACK_FULL, {line, 6'b0}, 6, 0, 0);
    end else if (st != ST_I) begin
      set_state(line, ST_I, '0, '0);
    end
    return 1;
  endfunction

  function void cmd_raw(req_flit_t f);
    cmd_t c;
    c = '0;
    c.kind = CMD_RAW;
    c.raw = f;
    cmds.push_back(c);
  endfunction

  function void cmd_stash(req_op_e op, longint unsigned k, bit valid, node_t target, int cls = 0, int part = 0);
    cmd_req(op, k, cls, part);
    cmds[cmds.size()-1].stash_valid = valid;
    cmds[cmds.size()-1].stash_nid = target;
  endfunction

  // One stash of a built class to a random other requester, now and then to a target that is
  // not valid (StashNIDValid clear, a node that is not a requester, or ourselves)
  function void random_stash(line_t line, int cls, int part);
    req_op_e ops[$];
    int target;
    bit valid = 1;
    node_t target_nid;
    foreach (STASH_OP[i]) if (req_supported(STASH_OP[i])) ops.push_back(STASH_OP[i]);
    if (ops.size() == 0) return;
    do target = tb_rng::below(NUM_RN); while (target == idx);
    target_nid = RN_BASE + node_t'(target);
    if (tb_rng::chance(stash_bad_target_percent))
      case (tb_rng::below(3))
        0: valid = 0;
        1: target_nid = HOME_NID;
        default: target_nid = nid;
      endcase
    issue(ops[tb_rng::below(ops.size())], {line, 6'b0}, 6, cls, part, 0, '1, valid, target_nid);
  endfunction

  // Home messages
  function void recv_rsp(rsp_flit_t f);
    int txn = int'(f.txn_id);
    if (f.opcode != RSP_PCRD_GRANT) tb_retry_check::first_response(idx, txn, f.opcode == RSP_RETRY_ACK);
    case (f.opcode)
      RSP_PCRD_GRANT: begin
        tb_retry_check::grant(idx, int'(f.pcrd_type), int'(f.part_id));
        grant(int'(f.pcrd_type), int'(f.part_id));
      end
      RSP_RETRY_ACK: begin
        if (!ot.exists(txn) || ot[txn].phase != PH_SENT)
          tb_ctx::fail($sformatf("requester %0d got RetryAck for TxnID 0x%03h with no request in flight", idx, txn));
        tb_retry_check::retry_ack(idx, int'(f.pcrd_type), int'(f.part_id), txn);
        ot[txn].phase = PH_RETRIED;
        retry_queue.push_back(txn);
      end
      RSP_DBID_RESP: begin
        if (!ot.exists(txn) || ot[txn].data_sent ||
            (!ot[txn].raw && !(req_kind(ot[txn].req.opcode) inside {KIND_WRITE, KIND_ATOMIC}) &&
             ot[txn].req.opcode != REQ_WRITE_UNIQUE_FULL_STASH))
          tb_ctx::fail($sformatf("requester %0d got DBIDResp for TxnID 0x%03h", idx, txn));
        if (ot[txn].raw) raw_write_data(txn, f);
        else write_data(txn, f);
      end
      RSP_COMP_DBID_RESP: begin
        if (!ot.exists(txn))
          tb_ctx::fail($sformatf("requester %0d got CompDBIDResp for unknown TxnID 0x%03h", idx, txn));
        copyback_data(txn, f);
      end
      RSP_COMP: begin
        if (!ot.exists(txn))
          tb_ctx::fail($sformatf("requester %0d got Comp for unknown TxnID 0x%03h", idx, txn));
        if (ot[txn].raw) begin
          raw_comp[txn] = f;
          if (ot[txn].req.opcode inside {REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE}) send_ack(ot[txn].req.qos, f.dbid);
          finish(txn);
        end else begin
          comp(txn, f);
        end
      end
      default:
        tb_ctx::fail($sformatf("requester %0d got RSP opcode 0x%02h", idx, f.opcode));
    endcase
  endfunction

  // Retry rule: at most RETRY_DEPTH requests of one class that the home may still retry or has
  // retried without a credit yet. A request sent with AllowRetry set counts until it finishes,
  // because only its first response would tell that it was accepted.
  function bit retry_room(int cls);
    int n = 0;
    if (break_retry_rule) return 1;
    foreach (ot[t])
      if (qos_class(ot[t].req.qos) == cls && (ot[t].phase == PH_RETRIED || ot[t].req.allow_retry)) n++;
    return n < RETRY_DEPTH;
  endfunction

  // Send again, with AllowRetry set, a retried request that the home did not queue
  function void resend_uncredited();
    foreach (retry_queue[i]) send(ot[retry_queue[i]]);
    foreach (retry_queue[i]) ot[retry_queue[i]].phase = PH_SENT;
    retry_queue.delete();
  endfunction

  // Spend a credit on the oldest retried request of its class and partition
  function void grant(int cls, int part);
    int pos = -1;
    foreach (retry_queue[i]) begin
      ot_t o = ot[retry_queue[i]];
      if (qos_class(o.req.qos) == cls && o.req.part_id == part) begin
        pos = i;
        break;
      end
    end
    if (pos < 0) begin
      req_flit_t r = make_req(REQ_PCRD_RETURN, '0, 0, cls, part);
      r.allow_retry = 0;
      r.pcrd_type = class_t'(cls);
      r.exp_comp_ack = 0;
      grants_returned++;
      mesh.send_req(r);
      return;
    end

    begin
      int txn = retry_queue[pos];
      retry_queue.delete(pos);
      ot[txn].phase = PH_SENT;
      if (hijack.size() != 0) begin
        req_flit_t h = hijack.pop_front();
        h.allow_retry = 0;
        h.pcrd_type = class_t'(cls);
        h.part_id = part_t'(part);
        h.qos = qos_t'({2'(cls), 2'b00});
        issue_raw(h);
        send(ot[txn]);
      end else if (tr.pcrd_return_percent > 0 && tb_rng::chance(tr.pcrd_return_percent)) begin
        req_flit_t r = make_req(REQ_PCRD_RETURN, '0, 0, cls, part);
        r.allow_retry = 0;
        r.pcrd_type = class_t'(cls);
        r.exp_comp_ack = 0;
        grants_returned++;
        mesh.send_req(r);
        send(ot[txn]);
      end else begin
        ot[txn].req.allow_retry = 0;
        ot[txn].req.pcrd_type = class_t'(cls);
        send(ot[txn]);
      end
    end
  endfunction

  function void send_ack(qos_t qos, txn_t dbid);
    rsp_flit_t ack = '0;
    ack.qos = qos;
    ack.tgt_id = HOME_NID;
    ack.src_id = nid;
    ack.txn_id = dbid;
    ack.opcode = RSP_COMP_ACK;
    mesh.send_rsp(ack);
  endfunction

  // Comp of a dataless request or a write. Its fields were checked against the model on TXRSP.
  function void comp(int txn, rsp_flit_t f);
    ot_t o = ot[txn];
    line_t line = pa_line(o.req.addr);
    int st = state(line);
    int next;
    if (req_kind(o.req.opcode) == KIND_ATOMIC) begin
      `TB_ASSERT($sformatf("requester %0d Comp for %s TxnID 0x%03h, an AtomicStore", idx, o.req.opcode.name(), txn),
                 atomic_store(o.req.opcode))
      `TB_ASSERT($sformatf("requester %0d Comp for %s TxnID 0x%03h after its operand", idx, o.req.opcode.name(), txn),
                 o.data_sent)
      last_atomic_err = f.resp_err;
      atomics_done++;
      finish(txn);
      return;
    end
    case (o.req.opcode)
      REQ_EVICT, REQ_CLEAN_SHARED, REQ_CLEAN_INVALID, REQ_MAKE_INVALID: ;
      REQ_CLEAN_UNIQUE: begin
        if (o.req.excl) begin
          last_excl = f.resp_err;
          if (f.resp_err == RESPERR_EXOK) excl_pass++;
          else excl_fail++;
        end
        // A copy lost to a crossing snoop comes back as UCE
        if (f.resp == RESP_UC && st == ST_I) cu_from_i++;
        if (f.resp == RESP_UC) begin
          next = st == ST_SD ? ST_UD : st == ST_SC ? ST_UC : st == ST_I ? ST_UCE : st;
          if (next == ST_UCE) set_state(line, next, '0, '0);
          else if (next != st) set_state(line, next, cache[line].data, '1);
        end
        send_ack(o.req.qos, f.dbid);
      end
      REQ_MAKE_UNIQUE: begin
        // The line is written whole at once, so no old data is needed
        if (f.resp == RESP_UC) begin
          set_state(line, ST_UCE, '0, '0);
          store(line, '1);
        end
        send_ack(o.req.qos, f.dbid);
      end
      REQ_STASH_ONCE_SHARED, REQ_STASH_ONCE_UNIQUE: begin
        `TB_CHECK($sformatf("requester %0d %s Comp Resp", idx, o.req.opcode.name()), RESP_I, f.resp)
      end
      REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL, REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL,
      REQ_WRITE_UNIQUE_FULL_STASH: begin
        `TB_ASSERT($sformatf("requester %0d Comp for %s TxnID 0x%03h after its data", idx, o.req.opcode.name(), txn),
                   o.data_sent)
        if (o.req.excl) begin
          last_excl = f.resp_err;
          if (f.resp_err == RESPERR_EXOK) excl_pass++;
          else excl_fail++;
        end
      end
      default:
        tb_ctx::fail($sformatf("requester %0d got Comp for %s TxnID 0x%03h", idx, o.req.opcode.name(), txn));
    endcase
    finish(txn);
  endfunction

  function void write_data(int txn, rsp_flit_t f);
    dat_flit_t d = '0;
    rsp_flit_t none = '0;
    int delay = wr_data_delay;
    last_dbid = f.dbid;
    d.qos = ot[txn].req.qos;
    d.tgt_id = f.src_id;
    d.src_id = nid;
    d.txn_id = f.dbid;
    d.opcode = DAT_NON_COPY_BACK_WR_DATA;
    if (operand_extra inside {EXTRA_OTHER_NODE, EXTRA_DATAID_2, EXTRA_DATAID_3}) begin
      dat_flit_t x = d;
      x.src_id = operand_extra == EXTRA_OTHER_NODE ? operand_extra_src : nid;
      x.data_id = operand_extra == EXTRA_DATAID_2 ? 2'd2 : operand_extra == EXTRA_DATAID_3 ? 2'd3 : 2'd0;
      x.be = ot[txn].wmask[31:0] | ot[txn].wmask[63:32];
      x.data = tb_rng::data256();
      x.resp_err = operand_extra_err;
      mesh.send_dat(x);
    end
    for (int b = 0; b < 2; b++) begin
      d.data_id = dataid_t'(b);
      d.be = ot[txn].wmask[b*32+:32];
      d.data = ot[txn].wdata[b*256+:256];
      d.resp_err = (wr_data_err && b == 0) ? RESPERR_DERR : RESPERR_OK;
      if (ot[txn].operand_err[b]) d.resp_err = ot[txn].operand_code;
      if (b == wr_cancel_slot) begin
        send_cancel(d, delay);
        delay += wr_cancel_gap;
      end
      send_later(1, d, none, delay);
      if (b == 0 && operand_extra == EXTRA_REPEAT) begin
        dat_flit_t x = d;
        x.be = ot[txn].wmask[31:0] | ot[txn].wmask[63:32];
        x.data = tb_rng::data256();
        x.resp_err = operand_extra_err;
        send_later(1, x, none, delay);
      end
    end
    operand_extra = EXTRA_NONE;
    wr_cancel_slot = -1;
    wr_data_err = 0;
    ot[txn].data_sent = 1;
  endfunction

  function void send_cancel(dat_flit_t d, int delay);
    dat_flit_t x = d;
    x.opcode = DAT_WRITE_DATA_CANCEL;
    x.be = '0;
    x.data = ~d.data;
    x.resp_err = RESPERR_OK;
    send_later(1, x, '0, delay);
  endfunction

  // Operand of an atomic answered with an error goes to the sink DBID
  function void raw_write_data(int txn, rsp_flit_t f);
    dat_flit_t d = '0;
    d.qos = ot[txn].req.qos;
    d.tgt_id = f.src_id;
    d.src_id = nid;
    d.txn_id = f.dbid;
    d.opcode = DAT_NON_COPY_BACK_WR_DATA;
    for (int b = 0; b < 2; b++) begin
      d.data_id = dataid_t'(b);
      d.be = b == 0 ? 32'h0000_00ff : '0;
      d.data = tb_rng::data256();
      mesh.send_dat(d);
    end
  endfunction

  function void copyback_data(int txn, rsp_flit_t f);
    ot_t o = ot[txn];
    line_t line = pa_line(o.req.addr);
    int st = state(line);
    resp_e resp;
    logic [63:0] mask;
    line_data_t data;
    dat_flit_t d;
    int next;
    int delay = 0;

    if (o.raw) begin
      resp = RESP_I;
      mask = '0;
      data = '0;
    end else begin
      data = cache.exists(line) ? cache[line].data : '0;
      case (st)
        ST_UD: begin resp = RESP_UD_PD; mask = '1; end
        ST_SD: begin resp = RESP_SD_PD; mask = '1; end
        ST_UDP: begin resp = RESP_UD_PD; mask = cache[line].mask; end
        ST_UC: begin resp = RESP_UC; mask = '1; end
        ST_SC: begin resp = RESP_SC; mask = '1; end
        default: begin resp = RESP_I; mask = '0; end
      endcase
    end

    if (!o.raw) tb_ctx::model(cm_rn_sent(idx, longint'(line)));
    last_dbid = f.dbid;
    d = '0;
    d.qos = o.req.qos;
    d.tgt_id = f.src_id;
    d.src_id = nid;
    d.txn_id = f.dbid;
    d.home_nid = f.src_id;
    d.opcode = (o.raw && req_kind(o.req.opcode) != KIND_COPYBACK) ? DAT_NON_COPY_BACK_WR_DATA : DAT_COPY_BACK_WR_DATA;
    d.resp = resp;
    for (int b = 0; b < 2; b++) begin
      d.data_id = dataid_t'(b);
      d.be = mask[b*32+:32];
      d.data = data[b*256+:256];
      if (b == wr_cancel_slot) begin
        send_cancel(d, delay);
        delay += wr_cancel_gap;
      end
      send_later(1, d, '0, delay);
    end
    wr_cancel_slot = -1;

    if (!o.raw) begin
      if (o.req.opcode == REQ_WRITE_CLEAN_FULL) begin
        next = st == ST_UD ? ST_UC : st == ST_SD ? ST_SC : st;
        if (next != st) set_state(line, next, data, '1);
      end else if (st != ST_I) begin
        set_state(line, ST_I, '0, '0);
      end
    end
    finish(txn);
  endfunction

  function void recv_dat(dat_flit_t f);
    int txn = int'(f.txn_id);
    if (f.opcode != DAT_COMP_DATA)
      tb_ctx::fail($sformatf("requester %0d got DAT opcode 0x%0h", idx, f.opcode));

    // A pulled stash arrives on TxnID = DBID = the home ID. Our own read's CompData carries the
    // ID of another transaction as its DBID, so the two never mix up.
    if (pulls.exists(txn) && f.dbid == f.txn_id) begin
      stash_data(f);
      return;
    end
    tb_retry_check::first_response(idx, txn, 0);
    if (!ot.exists(txn))
      tb_ctx::fail($sformatf("requester %0d got CompData for TxnID 0x%03h with no request outstanding", idx, txn));
    if (f.data_id > 1 || ot[txn].beats[f.data_id])
      tb_ctx::fail($sformatf("requester %0d got CompData beat %0d twice on TxnID 0x%03h", idx, f.data_id, txn));
    if (!ot[txn].raw && req_kind(ot[txn].req.opcode) == KIND_ATOMIC) begin
      atomic_data(txn, f);
      return;
    end
    if (!ot[txn].raw || req_kind(ot[txn].req.opcode) != KIND_ATOMIC)
      `TB_CHECK($sformatf("requester %0d CompData byte enables", idx), 32'hffffffff, f.be)
    ot[txn].beats[f.data_id] = 1'b1;
    ot[txn].data[f.data_id*256+:256] = f.data;
    if (f.data_id == 0 || ot[txn].beats == 2'b10) begin
      ot[txn].resp = f.resp;
      ot[txn].dbid = f.dbid;
      ot[txn].home = f.home_nid;
    end
    ot[txn].beat_err[f.data_id] = f.resp_err;
    if (ot[txn].beats == 2'b11) begin
      if (ot[txn].raw && req_kind(ot[txn].req.opcode) == KIND_ATOMIC) finish(txn);
      else read_done(txn);
    end
  endfunction

  // Stash snoop: pull unless a request of ours to the line is in flight or a copy would stay,
  // and otherwise decline at the test's rate
  function bit stash_answer(snp_flit_t f, int next);
    line_t line = f.addr;
    int id = int'(f.txn_id);
    bit pull = !busy.exists(line) && next == ST_I && !tb_rng::chance(stash_decline_percent);
    `TB_ASSERT($sformatf("requester %0d stash snoop on home ID %0d while a pull on that ID is in flight", idx, id),
               !pulls.exists(id))
    if (pull) begin
      pull_t p = '0;
      p.line = line;
      p.qos = f.qos;
      pulls[id] = p;
      pull_line[line] = id;
      stash_pulled++;
    end else begin
      stash_declined++;
    end
    return pull;
  endfunction

  // A clean line that arrives with DERR on either beat is dropped at once, because its data must
  // not be used and the home may have let memory fall back to an older value. A dirty line is
  // the only copy there is, so it is kept.
  function bit drop_bad_line(int next, logic [1:0][1:0] beat_err);
    if (!(next inside {ST_SC, ST_UC})) return 0;
    if (beat_err[0] != RESPERR_DERR && beat_err[1] != RESPERR_DERR) return 0;
    derr_dropped++;
    return 1;
  endfunction

  // CompData of a pulled stash; the target takes the line and acknowledges on the home ID
  function void stash_data(dat_flit_t f);
    int id = int'(f.txn_id);
    pull_t p = pulls[id];
    int e_resp, e_err0, e_err1, next;
    bit [255:0] d0, d1;
    `TB_CHECK($sformatf("requester %0d stash CompData byte enables", idx), 32'hffffffff, f.be)
    if (p.beats[f.data_id])
      tb_ctx::fail($sformatf("requester %0d got stash CompData beat %0d twice on home ID %0d", idx, f.data_id, id));
    if (p.beats == 2'b00) begin
      p.resp = f.resp;
      p.home = f.home_nid;
      if (f.src_id == HOME_NID) stash_from_home++;
      else if (f.src_id == SN_NID) stash_from_sub++;
      else stash_from_peer++;
    end else begin
      `TB_CHECK($sformatf("requester %0d stash CompData Resp alike on both beats", idx), p.resp, f.resp)
    end
    p.beats[f.data_id] = 1'b1;
    p.data[f.data_id*256+:256] = f.data;
    p.beat_err[f.data_id] = f.resp_err;
    pulls[id] = p;
    if (p.beats != 2'b11) return;

    `TB_CHECK($sformatf("requester %0d stash CompData HomeNID", idx), HOME_NID, p.home)
    tb_ctx::model(cm_rn_stash_read(idx, id, e_resp, e_err0, e_err1, d0, d1));
    `TB_CHECK($sformatf("requester %0d stash of line %h resp", idx, p.line), e_resp, p.resp)
    `TB_CHECK($sformatf("requester %0d stash of line %h beat 0 resp_err", idx, p.line), e_err0, p.beat_err[0])
    `TB_CHECK($sformatf("requester %0d stash of line %h beat 1 resp_err", idx, p.line), e_err1, p.beat_err[1])
    if (e_err0 != RESPERR_DERR)
      `TB_CHECK_DATA($sformatf("requester %0d stash of line %h data beat 0", idx, p.line), d0, p.data[255:0])
    if (e_err1 != RESPERR_DERR)
      `TB_CHECK_DATA($sformatf("requester %0d stash of line %h data beat 1", idx, p.line), d1, p.data[511:256])
    `TB_ASSERT($sformatf("requester %0d holds no copy of line %h when its stash arrives", idx, p.line),
               state(p.line) == ST_I)
    case (p.resp)
      RESP_SC: next = ST_SC;
      RESP_UC: next = ST_UC;
      RESP_UD_PD: next = ST_UD;
      default: next = ST_I;
    endcase
    if (drop_bad_line(next, p.beat_err)) next = ST_I;
    if (next != ST_I) set_state(p.line, next, p.data, '1);
    send_ack(p.qos, txn_t'(id));
    pulls.delete(id);
    pull_line.delete(p.line);
  endfunction

  // Bytes an atomic operates on: the lower half of an AtomicCompare, else the whole window
  function logic [63:0] atomic_target(req_flit_t r);
    int bytes = 1 << r.size;
    if (r.opcode == REQ_ATOMIC_COMPARE) bytes = bytes / 2;
    return ((64'h1 << bytes) - 1) << r.addr[5:0];
  endfunction

  // CompData of an atomic carries the old target bytes at their own lanes and nothing else.
  // The values are checked against the reference model on TXDAT, and the shape here. No CompAck.
  function void atomic_data(int txn, dat_flit_t f);
    ot_t o = ot[txn];
    logic [63:0] target = atomic_target(o.req);
    logic [31:0] be = target[f.data_id*32+:32];
    logic [255:0] outside;
    string name = $sformatf("requester %0d %s TxnID 0x%03h CompData beat %0d", idx, o.req.opcode.name(), txn,
                            f.data_id);
    `TB_ASSERT({name, " answers an atomic that returns data"}, !atomic_store(o.req.opcode))
    `TB_ASSERT({name, " follows the operand"}, o.data_sent)
    `TB_CHECK({name, ": byte enables"}, be, f.be)
    for (int b = 0; b < 32; b++) outside[b*8+:8] = be[b] ? 8'h00 : f.data[b*8+:8];
    `TB_CHECK_DATA({name, ": bytes outside the target"}, 256'h0, outside)
    `TB_CHECK({name, ": Resp"}, RESP_I, f.resp)
    `TB_CHECK({name, ": HomeNID"}, HOME_NID, f.home_nid)
    ot[txn].beats[f.data_id] = 1'b1;
    ot[txn].data[f.data_id*256+:256] = f.data;
    ot[txn].beat_err[f.data_id] = f.resp_err;
    if (ot[txn].beats == 2'b11) begin
      line_data_t d = ot[txn].data;
      atomic_old.push_back(128'(d >> (8 * int'(o.req.addr[5:0]))));
      last_atomic_err = resperr_e'(ot[txn].beat_err[o.req.addr[5]]);
      atomics_done++;
      finish(txn);
    end
  endfunction

  function void read_done(int txn);
    ot_t o = ot[txn];
    line_t line = pa_line(o.req.addr);
    int e_resp, e_err0, e_err1, next;
    bit [255:0] d0, d1;
    rsp_flit_t ack;

    `TB_CHECK($sformatf("requester %0d CompData HomeNID", idx), HOME_NID, o.home)
    if (!o.raw) begin
      tb_ctx::model(cm_rn_read(idx, txn, e_resp, e_err0, e_err1, d0, d1));
      `TB_CHECK($sformatf("requester %0d %s line %h resp", idx, o.req.opcode.name(), line), e_resp, o.resp)
      `TB_CHECK($sformatf("requester %0d %s line %h beat 0 resp_err", idx, o.req.opcode.name(), line), e_err0,
                o.beat_err[0])
      `TB_CHECK($sformatf("requester %0d %s line %h beat 1 resp_err", idx, o.req.opcode.name(), line), e_err1,
                o.beat_err[1])
      // Data of a DERR beat must not be used, so it is not compared
      if (e_err0 != RESPERR_DERR)
        `TB_CHECK_DATA($sformatf("requester %0d %s line %h data beat 0", idx, o.req.opcode.name(), line), d0,
                       o.data[255:0])
      if (e_err1 != RESPERR_DERR)
        `TB_CHECK_DATA($sformatf("requester %0d %s line %h data beat 1", idx, o.req.opcode.name(), line), d1,
                       o.data[511:256])
      case (o.resp)
        RESP_SC: next = ST_SC;
        RESP_UC: next = ST_UC;
        RESP_UD_PD: next = ST_UD;
        RESP_SD_PD: next = ST_SD;
        default: next = ST_I;
      endcase
      if (drop_bad_line(next, o.beat_err)) next = ST_I;
      if (next != ST_I) set_state(line, next, o.data, '1);
      if (o.req.excl) begin
        excl_line = line;
        excl_pending = 1;
        excl_no_snp = o.req.opcode == REQ_READ_NO_SNP;
      end
    end

    ack = '0;
    ack.qos = o.req.qos;
    ack.tgt_id = HOME_NID;
    ack.src_id = nid;
    ack.txn_id = o.dbid;
    ack.opcode = RSP_COMP_ACK;
    if (hold_acks) acks_held.push_back(ack);
    else mesh.send_rsp(ack);
    finish(txn);
  endfunction

  function void send_snoop_stray(dat_flit_t d, line_t line, logic [255:0] first_beat);
    d.src_id = snoop_stray[line] == STRAY_SNP_OTHER_NODE ? snoop_stray_src : nid;
    d.data_id = '0;
    d.data = ~first_beat;
    d.be = '1;
    d.resp_err = snoop_stray_err;
    if (tb_ctx::trace)
      $display("%0d requester %0d stray snoop beat from node 0x%02h on ID 0x%03h", tb_ctx::cycle, idx, d.src_id,
               d.txn_id);
    snoop_stray.delete(line);
    snoop_strays++;
    send_later(1, d, '0, snp_resp_delay);
  endfunction

  // Snoops are answered at once, even with our own request outstanding
  function void recv_snp(snp_flit_t f);
    line_t line = f.addr;
    int st = state(line);
    bit copyback_pending = 0;
    bit dirty = st == ST_UD || st == ST_SD || st == ST_UDP;
    bit full = st == ST_UC || st == ST_UD || st == ST_SC || st == ST_SD;
    line_data_t data = cache.exists(line) ? cache[line].data : '0;
    logic [63:0] mask = cache.exists(line) ? cache[line].mask : '0;
    int next = st;
    resp_e resp = RESP_I;
    resp_e fwd_state = RESP_I;
    bit forward = 0;
    int kind = 0;   // 0 SnpResp, 1 SnpRespFwded, 2 SnpRespData, 3 SnpRespDataPtl, 4 SnpRespDataFwded
    bit pull = 0;
    logic [1:0] bad = '0;
    bit random_bad = 0;

    // A copyback outstanding changes nothing in the answer; it is only counted
    if (busy.exists(line)) begin
      ot_t o = ot[busy[line]];
      copyback_pending = req_kind(o.req.opcode) == KIND_COPYBACK;
      if (copyback_pending) begin
        copyback_crossed++;
        tb_cov::copyback_crossed(f);
      end
    end
    `TB_ASSERT($sformatf("snoop to requester %0d comes from the home", idx), f.src_id == HOME_NID)
    if (snoop_err_beats.exists(line)) begin
      bad = snoop_err_beats[line];
      snoop_err_beats.delete(line);
      if (second_snoop_err_beats.exists(line)) begin
        snoop_err_beats[line] = second_snoop_err_beats[line];
        second_snoop_err_beats.delete(line);
      end
    end
    if (bad == 0 && snoop_err_percent > 0 && tb_rng::chance(snoop_err_percent)) begin
      bad = 2'(tb_rng::range(1, 3));
      random_bad = 1;
    end

    case (f.opcode)
      SNP_MAKE_INVALID: next = ST_I;
      SNP_STASH_SHARED, SNP_STASH_UNIQUE, SNP_MAKE_INVALID_STASH: begin
        // The filter is inclusive and a recorded target gets no StashOnce snoop
        if (f.opcode == SNP_MAKE_INVALID_STASH) next = ST_I;
        else `TB_ASSERT($sformatf("requester %0d holds line %h when snooped with %s", idx, line, f.opcode.name()),
                        st == ST_I)
        pull = stash_answer(f, next);
        tb_cov::stash_snoop(f.opcode, st, pull);
      end
      SNP_UNIQUE, SNP_CLEAN_INVALID: begin
        next = ST_I;
        if (st == ST_UDP) begin kind = 3; resp = RESP_I_PD; end
        else if (dirty) begin kind = 2; resp = RESP_I_PD; end
      end
      SNP_SHARED_FWD, SNP_CLEAN_FWD, SNP_NOT_SHARED_DIRTY_FWD, SNP_ONCE_FWD: begin
        fwd_state = f.opcode == SNP_ONCE_FWD ? RESP_I : RESP_SC;
        if (full && fwd_decline.exists(line)) begin
          fwd_decline.delete(line);
          kind = 2;
          next = ST_SC;
          resp = dirty ? RESP_SC_PD : RESP_SC;
        end else if (full) begin
          forward = 1;
          if (f.opcode == SNP_ONCE_FWD) begin
            kind = 1;
            resp = (st == ST_SD) ? RESP_SD : (st == ST_SC) ? RESP_SC : RESP_UC;
          end else if (dirty && fwd_pass_dirty.exists(line)) begin
            fwd_pass_dirty.delete(line);
            kind = 4;
            next = ST_SC;
            resp = RESP_SC_PD;
          end else begin
            kind = 1;
            next = dirty ? ST_SD : ST_SC;
            resp = dirty ? RESP_SD : RESP_SC;
          end
        end else if (st == ST_UDP) begin
          kind = 3;
          resp = RESP_I_PD;
          next = ST_I;
        end else if (st == ST_UCE && f.opcode == SNP_ONCE_FWD) begin
          resp = RESP_UC;
        end else begin
          next = ST_I;
        end
      end
      SNP_CLEAN_SHARED: begin
        if (st == ST_UDP) begin kind = 3; resp = RESP_I_PD; next = ST_I; end
        else if (st == ST_UD) begin kind = 2; resp = RESP_UC_PD; next = ST_UC; end
        else if (st == ST_SD) begin kind = 2; resp = RESP_SC_PD; next = ST_SC; end
        else if (st == ST_UC || st == ST_UCE) resp = RESP_UC;
        else if (st == ST_SC) resp = RESP_SC;
      end
      SNP_SHARED, SNP_CLEAN, SNP_NOT_SHARED_DIRTY, SNP_ONCE: begin
        if (st == ST_UDP) begin kind = 3; resp = RESP_I_PD; next = ST_I; end
        else if (dirty) begin kind = 2; resp = RESP_SC_PD; next = ST_SC; end
        else if (full) begin resp = RESP_SC; next = ST_SC; end
        else next = ST_I;
      end
      default: tb_ctx::fail($sformatf("requester %0d got snoop opcode 0x%02h", idx, f.opcode));
    endcase

    // A random error goes only where the reference model predicts its outcome
    if (random_bad) begin
      if (cm_snoop_error_ok(int'(f.txn_id), idx, st, kind) != 0) snoop_errs++;
      else bad = '0;
    end

    if (next != st) begin
      if (next == ST_I) set_state(line, ST_I, '0, '0);
      else set_state(line, next, data, mask);
    end

    if (forward) begin
      dat_flit_t d = '0;
      tb_ctx::model(cm_rn_forwarded(idx, longint'(line)));
      d.qos = f.qos;
      d.tgt_id = f.fwd_nid;
      d.src_id = nid;
      d.txn_id = f.fwd_txn_id;
      d.home_nid = f.src_id;
      d.opcode = DAT_COMP_DATA;
      d.resp = fwd_state;
      d.dbid = f.txn_id;
      d.be = '1;
      for (int b = 0; b < 2; b++) begin
        d.data_id = dataid_t'(b);
        d.data = data[b*256+:256];
        mesh.send_node_dat(d);
      end
    end

    if (kind <= 1) begin
      rsp_flit_t r = '0;
      r.qos = f.qos;
      r.tgt_id = f.src_id;
      r.src_id = nid;
      r.txn_id = f.txn_id;
      r.opcode = kind == 1 ? RSP_SNP_RESP_FWDED : RSP_SNP_RESP;
      r.resp = resp;
      r.fwd_state = kind == 1 ? fwd_state : RESP_I;
      r.data_pull = pull;
      r.resp_err = bad != 0 ? RESPERR_NDERR : RESPERR_OK;
      send_later(0, '0, r, snp_resp_delay);
    end else begin
      dat_flit_t d = '0;
      tb_ctx::model(cm_rn_sent(idx, longint'(line)));
      d.qos = f.qos;
      d.tgt_id = f.src_id;
      d.src_id = nid;
      d.txn_id = f.txn_id;
      d.home_nid = f.src_id;
      d.opcode = kind == 2 ? DAT_SNP_RESP_DATA : kind == 3 ? DAT_SNP_RESP_DATA_PTL : DAT_SNP_RESP_DATA_FWDED;
      d.resp = resp;
      d.fwd_state = kind == 4 ? fwd_state : RESP_I;
      for (int b = 0; b < 2; b++) begin
        d.data_id = dataid_t'(b);
        d.be = (kind == 3) ? mask[b*32+:32] : '1;
        d.data = data[b*256+:256];
        d.resp_err = bad[b] ? RESPERR_DERR : RESPERR_OK;
        if (snoop_stray.exists(line) && snoop_stray_slot == b) send_snoop_stray(d, line, data[255:0]);
        send_later(1, d, '0, snp_resp_delay);
      end
    end

    // Store after the answer is built, so the answer carries the old line
    if (store_after_snoop.exists(line) && state(line) == ST_UC) begin
      store_after_snoop.delete(line);
      store(line, '1);
    end
    if (partial_store_after_snoop.exists(line) && state(line) == ST_UC) begin
      logic [63:0] partial = partial_store_after_snoop[line];
      partial_store_after_snoop.delete(line);
      set_state(line, ST_UCE, '0, '0);
      store(line, partial);
    end
  endfunction
endclass

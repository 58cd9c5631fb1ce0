// Requests on a broadcast lookup, with other requesters holding the line

  // R's own copy before the request: none, the SC sharer beside the holders, or a lone UC copy
  localparam int OWN_NONE = 0;
  localparam int OWN_SHARER = 1;
  localparam int OWN_ALONE = 2;

  // A case may arm an error on the answer of the first holder, and says whether that loses a
  // dirty line that some copy was made from, which starts a follow-up
  typedef struct {
    req_op_e op;
    int hold;
    int own;
    bit excl;
    logic [1:0] err;
    bit lost;
  } broadcast_case_t;

  broadcast_case_t broadcast_cases[$];

  function void broadcast_case(req_op_e op, int hold, int own = OWN_NONE, bit excl = 0, logic [1:0] err = '0,
                               bit lost = 0);
    broadcast_case_t c;
    c.op = op;
    c.hold = hold;
    c.own = own;
    c.excl = excl;
    c.err = err;
    c.lost = lost;
    broadcast_cases.push_back(c);
  endfunction

  // State another holder keeps after the broadcast snoop of a request class. The four shared
  // snoops leave at most SC, and a copy without data goes.
  function int broadcast_holder_after(req_op_e op, int st);
    case (op)
      REQ_READ_NO_SNP, REQ_EVICT: return st;
      REQ_READ_ONCE, REQ_READ_CLEAN, REQ_READ_NOT_SHARED_DIRTY, REQ_READ_SHARED:
        return st inside {ST_UD, ST_SD, ST_UC, ST_SC} ? ST_SC : ST_I;
      REQ_CLEAN_SHARED: return st == ST_UD ? ST_UC : st == ST_SD ? ST_SC : st == ST_UDP ? ST_I : st;
      default: return ST_I;
    endcase
  endfunction

  // State R ends in. MakeUnique writes its line whole at once, so it ends in UD.
  function int broadcast_requester_after(req_op_e op, int own_state, bit dirty);
    case (op)
      REQ_READ_CLEAN, REQ_READ_NOT_SHARED_DIRTY, REQ_READ_SHARED: return ST_SC;
      REQ_READ_UNIQUE: return dirty ? ST_UD : ST_UC;
      REQ_CLEAN_UNIQUE: return ST_UC;
      REQ_MAKE_UNIQUE: return ST_UD;
      REQ_CLEAN_SHARED: return own_state;
      default: return ST_I;
    endcase
  endfunction

  // After a follow-up every copy but a read's own is gone. The home leaves R the SC line it sent
  // with DERR, which R drops, and a CleanUnique's R takes UCE.
  function int broadcast_lost_after(req_op_e op);
    return op == REQ_CLEAN_UNIQUE ? ST_UCE : ST_I;
  endfunction

  // A read answered after a snoop error carries DERR, so R drops a clean line
  function int broadcast_bad_read_after(req_op_e op, int st, logic [1:0] err);
    if (err != 0 && req_kind(op) == KIND_READ && st inside {ST_SC, ST_UC}) return ST_I;
    return st;
  endfunction

  task t_broadcast_read_dataless();
    req_op_e dataless[5] = '{REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE, REQ_CLEAN_SHARED, REQ_CLEAN_INVALID, REQ_MAKE_INVALID};
    foreach (dataless[i]) require_built(dataless[i]);
    mem_latency(20, 80);
    broadcast_cases.delete();

    broadcast_case(REQ_READ_NO_SNP, HOLD_UD);
    broadcast_case(REQ_READ_ONCE, HOLD_UD);
    broadcast_case(REQ_READ_ONCE, HOLD_SHARED);
    broadcast_case(REQ_READ_ONCE, HOLD_UCE);
    broadcast_case(REQ_READ_CLEAN, HOLD_SD);
    broadcast_case(REQ_READ_CLEAN, HOLD_UC);
    broadcast_case(REQ_READ_NOT_SHARED_DIRTY, HOLD_UDP);
    broadcast_case(REQ_READ_NOT_SHARED_DIRTY, HOLD_NONE);
    broadcast_case(REQ_READ_SHARED, HOLD_UD);
    broadcast_case(REQ_READ_SHARED, HOLD_UDP);
    broadcast_case(REQ_READ_SHARED, HOLD_SD);
    broadcast_case(REQ_READ_SHARED, HOLD_UC);
    broadcast_case(REQ_READ_SHARED, HOLD_SHARED);
    broadcast_case(REQ_READ_SHARED, HOLD_NONE);
    broadcast_case(REQ_READ_UNIQUE, HOLD_UD);
    broadcast_case(REQ_READ_UNIQUE, HOLD_UDP);
    broadcast_case(REQ_READ_UNIQUE, HOLD_SD);
    broadcast_case(REQ_READ_UNIQUE, HOLD_UC);
    broadcast_case(REQ_READ_UNIQUE, HOLD_NONE);
    broadcast_case(REQ_CLEAN_UNIQUE, HOLD_SD, OWN_SHARER);
    broadcast_case(REQ_CLEAN_UNIQUE, HOLD_SHARED, OWN_SHARER);
    broadcast_case(REQ_CLEAN_UNIQUE, HOLD_UC, OWN_NONE, 1);
    broadcast_case(REQ_MAKE_UNIQUE, HOLD_UD);
    broadcast_case(REQ_MAKE_UNIQUE, HOLD_SHARED, OWN_SHARER);
    broadcast_case(REQ_CLEAN_SHARED, HOLD_UD);
    broadcast_case(REQ_CLEAN_SHARED, HOLD_SD, OWN_SHARER);
    broadcast_case(REQ_CLEAN_SHARED, HOLD_UDP);
    broadcast_case(REQ_CLEAN_SHARED, HOLD_NONE, OWN_ALONE);
    broadcast_case(REQ_CLEAN_INVALID, HOLD_UD);
    broadcast_case(REQ_CLEAN_INVALID, HOLD_SD);
    broadcast_case(REQ_CLEAN_INVALID, HOLD_UDP);
    broadcast_case(REQ_MAKE_INVALID, HOLD_UD);
    broadcast_case(REQ_MAKE_INVALID, HOLD_SHARED);
    broadcast_case(REQ_EVICT, HOLD_SD, OWN_SHARER);
    broadcast_case(REQ_EVICT, HOLD_NONE, OWN_ALONE);

    // Snoop errors
    broadcast_case(REQ_READ_SHARED, HOLD_UD, OWN_NONE, 0, 2'b10, 1);
    broadcast_case(REQ_READ_CLEAN, HOLD_SD, OWN_NONE, 0, 2'b01, 1);
    broadcast_case(REQ_READ_ONCE, HOLD_UD, OWN_NONE, 0, 2'b11, 1);
    broadcast_case(REQ_READ_NOT_SHARED_DIRTY, HOLD_UDP, OWN_NONE, 0, 2'b10);
    broadcast_case(REQ_READ_SHARED, HOLD_SHARED, OWN_NONE, 0, 2'b01);
    broadcast_case(REQ_READ_UNIQUE, HOLD_UD, OWN_NONE, 0, 2'b01);
    broadcast_case(REQ_READ_UNIQUE, HOLD_UC, OWN_NONE, 0, 2'b01);
    broadcast_case(REQ_CLEAN_SHARED, HOLD_UD, OWN_NONE, 0, 2'b10, 1);
    broadcast_case(REQ_CLEAN_SHARED, HOLD_SD, OWN_SHARER, 0, 2'b01, 1);
    broadcast_case(REQ_CLEAN_UNIQUE, HOLD_SD, OWN_SHARER, 0, 2'b10, 1);
    broadcast_case(REQ_CLEAN_INVALID, HOLD_UD, OWN_NONE, 0, 2'b11);
    broadcast_case(REQ_MAKE_UNIQUE, HOLD_UD, OWN_NONE, 0, 2'b01);
    broadcast_case(REQ_MAKE_INVALID, HOLD_SHARED, OWN_NONE, 0, 2'b01);
    broadcast_run(94000);
  endtask

  // Atomics, and WriteUniqueFullStash, which a broadcast does not deliver, so it runs as
  // WriteUniqueFull. An answer with an error makes the atomic's line bad and keeps every
  // snooped byte out of memory.
  task t_broadcast_snoop_error();
    atomics_on();
    require_stash();
    mem_latency(20, 80);
    broadcast_cases.delete();
    broadcast_case(REQ_ATOMIC_LOAD_ADD, HOLD_UD, OWN_NONE, 0, 2'b10);
    broadcast_case(REQ_ATOMIC_STORE_EOR, HOLD_SD, OWN_NONE, 0, 2'b01);
    broadcast_case(REQ_ATOMIC_SWAP, HOLD_SHARED, OWN_NONE, 0, 2'b01);
    broadcast_case(REQ_ATOMIC_COMPARE, HOLD_UDP, OWN_NONE, 0, 2'b10);
    broadcast_case(REQ_ATOMIC_LOAD_UMAX, HOLD_SD, OWN_SHARER, 0, 2'b11);
    broadcast_case(REQ_WRITE_UNIQUE_FULL_STASH, HOLD_UD, OWN_NONE, 0, 2'b01);
    broadcast_case(REQ_WRITE_UNIQUE_FULL_STASH, HOLD_SHARED, OWN_NONE, 0, 2'b01);
    broadcast_run(95000);
  endtask

  // Each case has a set of its own, so a free way is always there to flip
  task broadcast_run(longint unsigned base);
    int n = 0;
    foreach (broadcast_cases[i]) begin
      broadcast_case_t c = broadcast_cases[i];
      longint unsigned k = base + longint'(n);
      int r = n % NUM_RN;
      int q = (n + 7) % NUM_RN;
      int helper = c.own == OWN_SHARER ? r : (n + 13) % NUM_RN;
      int probe = (n + 21) % NUM_RN;
      int target = (n + 27) % NUM_RN;
      int way, q_before, helper_before, r_before;
      bit dirty;
      logic [31:0] count_before, count_after;
      longint followups;
      string what = $sformatf("%s on a broadcast lookup, %s holders", c.op.name(), hold_name(c.hold));

      if (c.excl) what = {"exclusive ", what};
      if (c.own == OWN_SHARER) what = {what, ", R an SC sharer"};
      if (c.own == OWN_ALONE) what = {what, ", R alone in UC"};
      if (c.err != 0) what = {what, $sformatf(", snoop error on beats %b", c.err)};

      // Holders, recorded by the filter before the poison
      set_holders(k, q, helper, c.hold);
      if (c.own == OWN_ALONE) make_holder(r, r, k, ST_UC);
      if (c.excl) begin
        env.rn[r].cmd_req(REQ_READ_SHARED, k, 0, 0, 6, 0, 1);
        wait_idle();
        expect_state(r, k, ST_SC);
      end
      q_before = env.rn[q].state(k_line(k));
      helper_before = env.rn[helper].state(k_line(k));
      r_before = env.rn[r].state(k_line(k));
      dirty = q_before inside {ST_UD, ST_SD, ST_UDP};

      apb_read(REG_SF_UNCORRECTABLE, count_before);
      flip_filter_way(k, c.hold != HOLD_NONE || c.own != OWN_NONE, way);
      if (c.err != 0) env.rn[q].snoop_err_beats[k_line(k)] = c.err;
      followups = cm_followups();
      if (req_kind(c.op) == KIND_ATOMIC)
        atomic_random(r, c.op, k, c.op == REQ_ATOMIC_COMPARE ? 4 : 3, 0, n % NUM_CLASS, n % NUM_PART);
      else if (c.op == REQ_WRITE_UNIQUE_FULL_STASH)
        env.rn[r].cmd_stash(c.op, k, 1, rn_nid(target), n % NUM_CLASS, n % NUM_PART);
      else
        env.rn[r].cmd_req(c.op, k, n % NUM_CLASS, n % NUM_PART, 6, 0, c.excl);
      wait_idle();

      if (c.lost) begin
        expect_state(r, k, broadcast_lost_after(c.op));
        expect_state(q, k, ST_I);
        if (helper != r) expect_state(helper, k, ST_I);
      end else begin
        expect_state(r, k, broadcast_bad_read_after(c.op, broadcast_requester_after(c.op, r_before, dirty), c.err));
        expect_state(q, k, broadcast_holder_after(c.op, q_before));
        if (helper != r) expect_state(helper, k, broadcast_holder_after(c.op, helper_before));
      end
      if (c.excl) `TB_CHECK({what, ": exclusive passes on a broadcast"}, RESPERR_EXOK, env.rn[r].last_excl)
      if (req_kind(c.op) == KIND_ATOMIC && c.err != 0)
        `TB_CHECK({what, ": RespErr of the bad line"}, atomic_store(c.op) ? RESPERR_NDERR : RESPERR_DERR,
                  env.rn[r].last_atomic_err)
      if (c.op == REQ_WRITE_UNIQUE_FULL_STASH) expect_state(target, k, ST_I);
      `TB_CHECK({what, ": armed snoop error used"}, 0, env.rn[q].snoop_err_beats.size())
      `TB_CHECK({what, ": follow-up rounds"}, followups + c.lost, cm_followups())
      apb_read(REG_SF_UNCORRECTABLE, count_after);
      `TB_CHECK({what, ": SF_UNCORRECTABLE_COUNT"}, count_before + 1, count_after)
      `TB_CHECK({what, ": error status"}, (1 << ERR_SF_UNCORRECTABLE) | (c.err != 0 ? 1 << ERR_SNOOP : 0),
                cm_log_status())
      check_one_error();

      // The update recorded every copy the request left, or the class sent none and the probe
      // misses and broadcasts, so either way its SnpUnique takes every copy
      probe_unique(k, probe, '{r, q, helper});
      poison_clear(k, way, what);
      check_line(k, n + 5);
      check_one_error();
      n++;
    end
  endtask

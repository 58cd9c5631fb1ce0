// Reference model of ingress and admission, written from the specification rules
package ingress_model_pkg;
  import ahn_pkg::*;

  typedef enum int {
    OUT_ACCEPT,
    OUT_CREDIT_ACCEPT,
    OUT_RETRY,
    OUT_ERROR,
    OUT_RELEASE,
    OUT_DROP
  } outcome_e;

  typedef struct {
    outcome_e  outcome;
    int        id;
    logic      below_min;
    bit        has_rsp;
    rsp_flit_t rsp;
    bit        has_dat;
    dat_send_t dat;
    bit        has_err;
    err_code_e err_code;
  } expect_t;

  // A waiting retry, with the count of its open starvation segment (see the
  // Starvation section), the class grant count at its RetryAck and the grants
  // of other classes since its RetryAck or the last grant of its class
  typedef struct {
    int part;
    int uid;
    int segment;
    int class_stamp;
    int other_classes;
  } retry_t;

  // A requester may be granted a younger retry of a class ahead of its oldest
  // this many times, by the Credit arbiter section
  localparam int BYPASS_GRANTS = 1;

  // A turn at a capped partition moves on after this many cycles with room
  // for its class and no offer of it, by the Admission section
  localparam int TURN_IDLE_CYCLES = 16;

  // Weighted round robin with aging over the classes
  typedef struct {
    int current;
    int run;
    int age[NUM_CLASS];
  } class_pick_t;

  class ingress_model;
    // Configuration as seen by the ingress
    int min_quota[NUM_PART];
    int max_quota[NUM_PART];
    int next_min[NUM_PART];
    int min_due;
    int next_max[NUM_PART];
    int max_due;
    int pause_from;
    int pause_until;
    int weight[NUM_CLASS];
    int age_limit;
    int slice;
    int rn_base;
    int home;

    // Admission
    int used[NUM_PART];
    bit free_id[NUM_REQ_ID];
    bit held[NUM_REQ_ID];
    int held_rn[NUM_REQ_ID];
    int held_class[NUM_REQ_ID];
    int held_part[NUM_REQ_ID];
    bit held_below_min[NUM_REQ_ID];

    // Retries and credit arbitration
    retry_t queue[NUM_RN][NUM_CLASS][$];
    int next_uid;
    int order[NUM_CLASS][$];
    int skips[NUM_RN][NUM_CLASS];
    class_pick_t pick_state;
    bit debt[NUM_PART];

    // Turns of capped partitions, and what the cycle started with
    bit capped[NUM_PART];
    int turn[NUM_PART];
    int turn_idle[NUM_PART];
    bit turn_idle_now[NUM_PART];
    bit capped_now[NUM_PART];
    bit waiting_start[NUM_CLASS][NUM_PART];
    bit below_max_start[NUM_PART];
    bit below_min_start[NUM_PART];
    bit took[NUM_CLASS][NUM_PART];

    // Offers each queue makes from the start of a cycle, used in the next:
    // its first choice, its choice once the first is granted, and whether the
    // first stays offered after a grant of a younger retry
    int first_now[NUM_CLASS][NUM_RN];
    int second_now[NUM_CLASS][NUM_RN];
    bit stays_now[NUM_CLASS][NUM_RN];
    int first_then[NUM_CLASS][NUM_RN];
    int second_then[NUM_CLASS][NUM_RN];
    bit stays_then[NUM_CLASS][NUM_RN];
    int granted_cycle[NUM_CLASS][NUM_RN];
    int granted_uid[NUM_CLASS][NUM_RN];
    bit offers_known;
    int now;

    // Partitions the test holds back, for the starvation measure, and those
    // held at their maximum, for the check of IDs taken by other classes
    bit held_back[NUM_PART];
    bit capped_back[NUM_PART];
    bit order_check;

    // Measurements
    int class_grants[NUM_CLASS];
    int worst_wait;
    int worst_free_wait;
    int worst_held_wait;
    int worst_hold_wait;
    int segments;
    int other_takes[NUM_CLASS][NUM_PART];
    int worst_other_takes;
    int worst_retry_wait;
    int offered_gap[NUM_CLASS];
    int worst_offered_gap;
    int worst_class_gap;
    string class_gap_excess;
    int strict_grants;
    int grants;
    int hits[string];

    function new(int slice_id, int rn_base_id, int home_id);
      slice = slice_id;
      rn_base = rn_base_id;
      home = home_id;
      reset_state();
    endfunction

    function void reset_state();
      for (int p = 0; p < NUM_PART; p++) begin
        min_quota[p] = 0;
        max_quota[p] = NUM_REQ_ID;
        next_min[p] = 0;
        next_max[p] = NUM_REQ_ID;
        used[p] = 0;
      end
      min_due = -1;
      max_due = -1;
      pause_from = -1;
      pause_until = -1;
      for (int i = 0; i < NUM_REQ_ID; i++) begin
        free_id[i] = 1;
        held[i] = 0;
      end
      for (int r = 0; r < NUM_RN; r++) begin
        for (int c = 0; c < NUM_CLASS; c++) begin
          queue[r][c].delete();
          skips[r][c] = 0;
          first_now[c][r] = -1;
          second_now[c][r] = -1;
          stays_now[c][r] = 0;
          first_then[c][r] = -1;
          second_then[c][r] = -1;
          stays_then[c][r] = 0;
          granted_cycle[c][r] = -10;
          granted_uid[c][r] = -1;
        end
      end
      for (int c = 0; c < NUM_CLASS; c++) begin
        class_grants[c] = 0;
        offered_gap[c] = 0;
        weight[c] = 1;
        order[c].delete();
        for (int r = 0; r < NUM_RN; r++) order[c].push_back(r);
        for (int p = 0; p < NUM_PART; p++) begin
          other_takes[c][p] = 0;
          took[c][p] = 0;
          waiting_start[c][p] = 0;
        end
      end
      pick_state = '{current: 0, run: 0, age: '{default: 0}};
      for (int p = 0; p < NUM_PART; p++) begin
        debt[p] = 0;
        capped[p] = 0;
        turn[p] = 0;
        turn_idle[p] = 0;
        turn_idle_now[p] = 0;
        capped_now[p] = 0;
        below_max_start[p] = 1;
        below_min_start[p] = 0;
        held_back[p] = 0;
        capped_back[p] = 0;
      end
      order_check = 1;
      offers_known = 0;
      next_uid = 0;
      age_limit = 0;
      worst_wait = 0;
      worst_free_wait = 0;
      worst_held_wait = 0;
      worst_hold_wait = 0;
      segments = 0;
      worst_other_takes = 0;
      worst_retry_wait = 0;
      worst_offered_gap = 0;
      worst_class_gap = 0;
      class_gap_excess = "";
      strict_grants = 0;
      grants = 0;
      hits.delete();
    endfunction

    function void note(string what);
      if (hits.exists(what)) hits[what]++;
      else hits[what] = 1;
    endfunction

    function int hit_count(string what);
      return hits.exists(what) ? hits[what] : 0;
    endfunction

    // A new configuration reaches the ingress in cycle `cycle`. New quotas
    // count from the next cycle, and shared entries are not handed out for
    // two cycles after a minimum changes.
    function void set_quotas(int cycle, int mins[NUM_PART], int maxes[NUM_PART]);
      bit changed = 0;
      for (int p = 0; p < NUM_PART; p++) begin
        next_max[p] = maxes[p];
        if (mins[p] != next_min[p]) changed = 1;
        next_min[p] = mins[p];
      end
      max_due = cycle + 1;
      if (changed) begin
        min_due = cycle + 1;
        pause_from = cycle + 1;
        pause_until = cycle + 2;
      end
    endfunction

    // Offers are registered: the arbiter of the next cycle sees the queues,
    // the quota rules and the skip counts as they are at the start of this
    // cycle. Capped partitions follow from the state at the start of the cycle.
    function void begin_cycle(int cycle);
      offers_known = (cycle == now + 1);
      now = cycle;
      if (min_due >= 0 && cycle >= min_due) begin
        for (int p = 0; p < NUM_PART; p++) min_quota[p] = next_min[p];
        min_due = -1;
      end
      if (max_due >= 0 && cycle >= max_due) begin
        for (int p = 0; p < NUM_PART; p++) max_quota[p] = next_max[p];
        max_due = -1;
      end
      for (int p = 0; p < NUM_PART; p++) begin
        bit any = 0;
        for (int c = 0; c < NUM_CLASS; c++) begin
          waiting_start[c][p] = waiting(c, p) != 0;
          took[c][p] = 0;
          if (waiting_start[c][p]) any = 1;
        end
        below_max_start[p] = used[p] < max_quota[p];
        below_min_start[p] = used[p] < min_quota[p];
        capped_now[p] = any && (capped[p] || !below_max_start[p]);
      end
      for (int c = 0; c < NUM_CLASS; c++) begin
        for (int r = 0; r < NUM_RN; r++) begin
          first_then[c][r] = first_now[c][r];
          second_then[c][r] = second_now[c][r];
          stays_then[c][r] = stays_now[c][r];
          queue_offers(c, r, first_now[c][r], second_now[c][r], stays_now[c][r]);
        end
      end
      for (int p = 0; p < NUM_PART; p++) begin
        bit offered = 0;
        for (int r = 0; r < NUM_RN; r++) begin
          int index = find_uid(r, turn[p], first_now[turn[p]][r]);
          if (index >= 0 && queue[r][turn[p]][index].part == p) offered = 1;
        end
        turn_idle_now[p] = capped_now[p] && quota_rules(turn[p], p) && !offered;
      end
    endfunction

    // A queue's oldest retry whose partition passes rules 2 to 5, limited by
    // its skips, and the same once that retry is granted
    function int oldest_offer(int c, int r, int skip_count, int leave_out);
      int first_entry = (leave_out == 0) ? 1 : 0;
      foreach (queue[r][c][i]) begin
        if (i != leave_out && quota_ok(c, queue[r][c][i].part)) begin
          if (i != first_entry && skip_count >= BYPASS_GRANTS) return -1;
          return i;
        end
      end
      return -1;
    endfunction

    function void queue_offers(int c, int r, output int first_uid, output int second_uid,
                               output bit stays);
      int first = oldest_offer(c, r, skips[r][c], -1);
      int second = -1;
      first_uid = -1;
      second_uid = -1;
      stays = 0;
      if (first < 0) return;
      first_uid = queue[r][c][first].uid;
      stays = (first == 0) || (skips[r][c] + 1 < BYPASS_GRANTS);
      second = oldest_offer(c, r, (first == 0) ? 0 : skips[r][c] + 1, first);
      if (second >= 0) second_uid = queue[r][c][second].uid;
    endfunction

    // Admission rules
    function int shared_in_use();
      int total = 0;
      for (int p = 0; p < NUM_PART; p++) begin
        if (used[p] > min_quota[p]) total += used[p] - min_quota[p];
      end
      return total;
    endfunction

    function int pool();
      int total = 0;
      for (int p = 0; p < NUM_PART; p++) total += min_quota[p];
      return (total >= MIN_QUOTA_SUM_MAX) ? 0 : MIN_QUOTA_SUM_MAX - total;
    endfunction

    function int free_count();
      int n = 0;
      foreach (free_id[i]) n += free_id[i];
      return n;
    endfunction

    function bit paused();
      return now >= pause_from && now <= pause_until;
    endfunction

    function bit shared_room(int c);
      int limit = pool() + ((c == TOP_CLASS) ? TOP_CLASS_HELD : 0);
      if (paused()) return 0;
      return shared_in_use() < limit;
    endfunction

    // Rule 5: a capped partition at or above its minimum is open only to the
    // class whose turn it is, judged by the usage the cycle started with
    function bit class_open(int c, int p);
      return !capped_now[p] || below_min_start[p] || turn[p] == c;
    endfunction

    // Rules 2 to 4
    function bit quota_rules(int c, int p);
      if (used[p] >= max_quota[p]) return 0;
      return (used[p] < min_quota[p]) || (!debt[p] && shared_room(c));
    endfunction

    function bit quota_ok(int c, int p);
      return class_open(c, p) && quota_rules(c, p);
    endfunction

    function bit admissible(int c, int p);
      return (free_count() != 0) && quota_ok(c, p);
    endfunction

    // Label of the admission case for coverage
    function string admission_case(int c, int p);
      if (free_count() == 0)
        return (used[p] < min_quota[p]) ? "retry_below_min_no_id" : "retry_no_id";
      if (used[p] >= max_quota[p]) return "retry_at_max";
      if (!class_open(c, p)) return "retry_reserved";
      if (used[p] < min_quota[p]) return "accept_below_min";
      if (debt[p]) return "retry_debt";
      if (shared_room(c)) begin
        if (c == TOP_CLASS && !shared_room(0)) return "accept_top_held";
        return "accept_shared";
      end
      if (paused()) return "retry_quota_pause";
      return (c == TOP_CLASS) ? "retry_top_held_full" : "retry_pool_full";
    endfunction

    function int lowest_free();
      for (int i = 0; i < NUM_REQ_ID; i++) if (free_id[i]) return i;
      return -1;
    endfunction

    function int highest_free();
      for (int i = NUM_REQ_ID - 1; i >= 0; i--) if (free_id[i]) return i;
      return -1;
    endfunction

    function int find_credit(int rn, int c, int p);
      for (int i = 0; i < NUM_REQ_ID; i++) begin
        if (held[i] && held_rn[i] == rn && held_class[i] == c && held_part[i] == p) return i;
      end
      return -1;
    endfunction

    function int waiting(int c, int p);
      int n = 0;
      for (int r = 0; r < NUM_RN; r++) begin
        foreach (queue[r][c][k]) if (queue[r][c][k].part == p) n++;
      end
      return n;
    endfunction

    function bit size_ok(req_op_e op, int size, int offset);
      int mask = (size <= 6) ? (1 << size) - 1 : 0;
      bit aligned = (offset & mask) == 0;
      if (size == 7) return 0;
      case (op)
        REQ_READ_NO_SNP, REQ_READ_ONCE, REQ_WRITE_NO_SNP_PTL, REQ_WRITE_UNIQUE_PTL: return aligned;
        REQ_ATOMIC_COMPARE: return size >= 1 && size <= 5 && aligned;
        default: begin
          if (req_kind(op) == KIND_ATOMIC) return size <= 3 && aligned;
          return size == 6 && offset == 0;
        end
      endcase
    endfunction

    // The request at the head of the queue
    function expect_t head(req_flit_t f);
      expect_t e;
      int offset = (int'(f.src_id) - rn_base + 256) % 256;
      bit source_ok = offset < NUM_RN;
      int rn = offset;
      int c = int'(f.qos) >> 2;
      int p = int'(f.part_id);
      bit malformed;
      err_code_e code;
      int credit;

      e.outcome = OUT_DROP;
      e.id = -1;
      e.below_min = 0;
      e.has_rsp = 0;
      e.rsp = '0;
      e.has_dat = 0;
      e.dat = '0;
      e.has_err = 0;
      e.err_code = ERR_NONE;

      if (f.opcode == REQ_PCRD_RETURN) begin
        credit = source_ok ? find_credit(rn, int'(f.pcrd_type), p) : -1;
        if (credit >= 0) begin
          release_credit(credit);
          e.outcome = OUT_RELEASE;
          note("credit_return");
        end else begin
          e.outcome  = OUT_DROP;
          e.has_err  = 1;
          e.err_code = source_ok ? ERR_NO_CREDIT : ERR_BAD_SOURCE;
          note("credit_return_dropped");
        end
        return e;
      end

      if (!source_ok) code = ERR_BAD_SOURCE;
      else if (!req_supported(f.opcode)) code = ERR_BAD_OPCODE;
      else if (!size_ok(f.opcode, int'(f.size), int'(f.addr[5:0]))) code = ERR_BAD_SIZE;
      else if (int'(f.addr[9:6]) != slice) code = ERR_BAD_SLICE;
      else code = ERR_NONE;
      malformed = code != ERR_NONE;
      credit = (source_ok && !f.allow_retry) ? find_credit(rn, c, p) : -1;

      if (malformed || (!f.allow_retry && credit < 0)) begin
        if (!malformed) code = ERR_NO_CREDIT;
        if (malformed && credit >= 0) begin
          release_credit(credit);
          note("malformed_credit_released");
        end
        e.outcome  = OUT_ERROR;
        e.has_err  = 1;
        e.err_code = code;
        error_reply(f, e);
        note($sformatf("error_%0s", code.name()));
        return e;
      end

      if (!f.allow_retry) begin
        e.outcome = OUT_CREDIT_ACCEPT;
        e.id = credit;
        e.below_min = held_below_min[credit];
        held[credit] = 0;
        note("accept_credited");
        return e;
      end

      if (waiting(c, p) == 0 && admissible(c, p)) begin
        note(admission_case(c, p));
        e.outcome = OUT_ACCEPT;
        e.id = lowest_free();
        e.below_min = used[p] < min_quota[p];
        free_id[e.id] = 0;
        used[p]++;
        take(c, p);
        return e;
      end

      if (waiting(c, p) != 0) note("retry_behind_waiting");
      if (!admissible(c, p)) note(admission_case(c, p));
      e.outcome = OUT_RETRY;
      e.has_rsp = 1;
      e.rsp.qos = f.qos;
      e.rsp.tgt_id = f.src_id;
      e.rsp.src_id = node_t'(home);
      e.rsp.txn_id = f.txn_id;
      e.rsp.opcode = RSP_RETRY_ACK;
      e.rsp.pcrd_type = class_t'(c);
      e.rsp.part_id = f.part_id;
      if (queue[rn][c].size() < RETRY_DEPTH) begin
        queue[rn][c].push_back('{part: p, uid: next_uid, segment: 0, class_stamp: class_grants[c],
                                 other_classes: 0});
        next_uid++;
      end else begin
        e.has_err  = 1;
        e.err_code = ERR_RETRY_OVERFLOW;
        note("retry_overflow");
      end
      return e;
    endfunction

    function void error_reply(req_flit_t f, ref expect_t e);
      req_kind_e kind = req_kind(f.opcode);
      if (kind == KIND_READ || (kind == KIND_ATOMIC && !atomic_store(f.opcode))) begin
        e.has_dat = 1;
        e.dat.tgt_id = f.src_id;
        e.dat.txn_id = f.txn_id;
        e.dat.opcode = DAT_COMP_DATA;
        e.dat.resp = RESP_I;
        e.dat.resp_err = RESPERR_NDERR;
        e.dat.dbid = SINK_DBID;
        e.dat.qos = f.qos;
        e.dat.zero_data = 1;
      end
      if (kind != KIND_READ) begin
        e.has_rsp = 1;
        e.rsp.qos = f.qos;
        e.rsp.tgt_id = f.src_id;
        e.rsp.src_id = node_t'(home);
        e.rsp.txn_id = f.txn_id;
        e.rsp.resp_err = RESPERR_NDERR;
        e.rsp.dbid = SINK_DBID;
        if (kind == KIND_WRITE || kind == KIND_COPYBACK || f.opcode == REQ_WRITE_UNIQUE_FULL_STASH ||
            atomic_store(f.opcode))
          e.rsp.opcode = RSP_COMP_DBID_RESP;
        else if (kind == KIND_ATOMIC) e.rsp.opcode = RSP_DBID_RESP;
        else e.rsp.opcode = RSP_COMP;
      end
    endfunction

    // A released ID, like a retired one, is free from the next cycle
    int released[$];

    function void release_credit(int id);
      held[id] = 0;
      released.push_back(id);
    endfunction

    // Turns move at the end of the cycle, from the state it started with and
    // the IDs taken during it
    function void end_cycle();
      foreach (released[i]) begin
        free_id[released[i]] = 1;
        used[held_part[released[i]]]--;
      end
      released.delete();
      for (int p = 0; p < NUM_PART; p++) begin
        if (capped_now[p] && (took[turn[p]][p] || !waiting_start[turn[p]][p] ||
                              (turn_idle_now[p] && turn_idle[p] == TURN_IDLE_CYCLES - 1))) begin
          turn_idle[p] = 0;
          for (int k = 1; k <= NUM_CLASS; k++) begin
            int c = (turn[p] + k) % NUM_CLASS;
            if (waiting_start[c][p]) begin
              turn[p] = c;
              break;
            end
          end
        end else if (turn_idle_now[p]) turn_idle[p]++;
        else turn_idle[p] = 0;
        capped[p] = capped_now[p];
      end
    endfunction

    // An ID of a partition taken by a class, by a grant or a new request,
    // and the check of the IDs of a capped partition taken by other classes
    function void take(int c, int p);
      took[c][p] = 1;
      for (int k = 0; k < NUM_CLASS; k++) begin
        if (waiting(k, p) == 0 || k == c) other_takes[k][p] = 0;
        else begin
          other_takes[k][p]++;
          if (capped_back[p] && other_takes[k][p] > worst_other_takes) worst_other_takes = other_takes[k][p];
        end
      end
    endfunction

    // Class pick: the aged classes first, the one with the highest count and
    // then the higher class, then the current class while its run is below
    // its weight, then the next class up
    function int pick_class(class_pick_t state, bit has[NUM_CLASS]);
      int w;
      int oldest = -1;
      for (int c = 0; c < NUM_CLASS; c++) begin
        if (has[c] && age_limit != 0 && state.age[c] >= age_limit &&
            (oldest < 0 || state.age[c] >= state.age[oldest]))
          oldest = c;
      end
      if (oldest >= 0) return oldest;
      w = (weight[state.current] == 0) ? 1 : weight[state.current];
      if (has[state.current] && state.run < w) return state.current;
      for (int k = 1; k <= NUM_CLASS; k++) begin
        if (has[(state.current+k)%NUM_CLASS]) return (state.current + k) % NUM_CLASS;
      end
      return -1;
    endfunction

    // The counts never stop here. The specification lets a counter stop at
    // 258 or above, and no test keeps a class waiting that long with aging on.
    function void count_class_grant(ref class_pick_t state, input int c, input bit has[NUM_CLASS]);
      if (c == state.current) state.run = (state.run < 15) ? state.run + 1 : 15;
      else begin
        state.current = c;
        state.run = 1;
      end
      for (int k = 0; k < NUM_CLASS; k++) begin
        if (k == c || !has[k]) state.age[k] = 0;
        else state.age[k]++;
      end
    endfunction

    bit adm[NUM_CLASS][NUM_PART];

    function void snapshot_admission();
      for (int c = 0; c < NUM_CLASS; c++)
      for (int p = 0; p < NUM_PART; p++) adm[c][p] = admissible(c, p);
    endfunction

    function int find_uid(int r, int c, int uid);
      if (uid < 0) return -1;
      foreach (queue[r][c][i]) if (queue[r][c][i].uid == uid) return i;
      return -1;
    endfunction

    // Offer of a requester in this cycle, as a queue index or -1. A queue
    // granted in the previous cycle offers its second choice when the grant
    // took its first, and otherwise keeps its first only if that survives
    // the skip.
    function int offer(int c, int r);
      if (granted_cycle[c][r] == now - 1) begin
        if (granted_uid[c][r] == first_then[c][r]) return find_uid(r, c, second_then[c][r]);
        return stays_then[c][r] ? find_uid(r, c, first_then[c][r]) : -1;
      end
      return find_uid(r, c, first_then[c][r]);
    endfunction

    // Offers of this cycle
    int offer_index[NUM_CLASS][NUM_RN];
    bit class_has[NUM_CLASS];

    function void find_offers();
      for (int c = 0; c < NUM_CLASS; c++) begin
        class_has[c] = 0;
        for (int r = 0; r < NUM_RN; r++) begin
          offer_index[c][r] = offer(c, r);
          if (offer_index[c][r] >= 0) class_has[c] = 1;
        end
      end
    endfunction

    // First requester in the class order with an offer
    function int pick_requester(int c);
      foreach (order[c][k]) if (offer_index[c][order[c][k]] >= 0) return order[c][k];
      return -1;
    endfunction

    // Mode of a retry's segment at a grant: 2 while its requester is held by
    // its oldest retry in a partition held back, 1 in a partition held back,
    // 0 otherwise
    function int segment_mode(int r, int c, int i);
      if (i > 0 && skips[r][c] >= BYPASS_GRANTS && held_back[queue[r][c][0].part]) return 2;
      return held_back[queue[r][c][i].part] ? 1 : 0;
    endfunction

    function void end_segment(int mode, int count);
      segments++;
      if (count > worst_wait) worst_wait = count;
      if (mode == 0 && count > worst_free_wait) worst_free_wait = count;
      if (mode == 1 && count > worst_held_wait) worst_held_wait = count;
      if (mode == 2 && count > worst_hold_wait) worst_hold_wait = count;
    endfunction

    // Segments count a grant of class c to rn carrying p, then the grant
    // ends the segments of the retry it is spent on and of rn's younger ones
    function void count_segments(int c, int rn, int p, int spent);
      for (int r = 0; r < NUM_RN; r++) begin
        foreach (queue[r][c][i]) begin
          int mode = segment_mode(r, c, i);
          bit counts;
          if (r == rn && i >= spent) continue;
          case (mode)
            2: counts = r != rn && p == queue[r][c][0].part;
            1: counts = r != rn && p == queue[r][c][i].part;
            default: counts = 1;
          endcase
          if (counts) queue[r][c][i].segment++;
        end
      end
      foreach (queue[rn][c][i]) begin
        if (i >= spent) begin
          end_segment(segment_mode(rn, c, i), queue[rn][c][i].segment);
          queue[rn][c][i].segment = 0;
        end
      end
    endfunction

    // Grants of other classes that a class with an offer sees before its own,
    // by the Starvation section. A retry adds the two grants decided before
    // it reaches the arbiter.
    function int class_gap_limit(int c);
      int n = 0;
      if (age_limit != 0) return age_limit + NUM_CLASS - 1;
      for (int k = 0; k < NUM_CLASS; k++) if (k != c) n += (weight[k] == 0) ? 1 : weight[k];
      return n;
    endfunction

    // Gaps between grants of a class, counted at a grant of class c from the
    // classes with an offer, which must always keep the bound, and from the
    // waiting retries, whose first excess is kept for a test that holds back
    // every partition it lets fail the quota rules. A retry counts only in
    // segment mode 0, so not while its requester is held by an oldest retry
    // in a partition held back.
    function string count_class_gaps(int c);
      string message = "";
      for (int k = 0; k < NUM_CLASS; k++) begin
        if (k == c || !class_has[k]) offered_gap[k] = 0;
        else offered_gap[k]++;
        if (offered_gap[k] > worst_offered_gap) worst_offered_gap = offered_gap[k];
        if (offered_gap[k] > class_gap_limit(k) && message == "")
          message = $sformatf("class %0d with an offer saw %0d grants of other classes, above %0d", k,
                              offered_gap[k], class_gap_limit(k));
      end
      for (int r = 0; r < NUM_RN; r++) begin
        for (int k = 0; k < NUM_CLASS; k++) begin
          foreach (queue[r][k][i]) begin
            if (k == c) queue[r][k][i].other_classes = 0;
            else if (segment_mode(r, k, i) == 0) begin
              queue[r][k][i].other_classes++;
              if (queue[r][k][i].other_classes > worst_class_gap)
                worst_class_gap = queue[r][k][i].other_classes;
              if (queue[r][k][i].other_classes > class_gap_limit(k) + 2 && class_gap_excess == "")
                class_gap_excess = $sformatf(
                    "a retry of rn %0d class %0d saw %0d grants of other classes, above %0d", r, k,
                    queue[r][k][i].other_classes, class_gap_limit(k) + 2);
            end
          end
        end
      end
      return message;
    endfunction

    // A PCrdGrant made in the current cycle. Returns an empty string when legal.
    function string grant(int c, int rn, int p);
      int index;
      int expect_rn;
      int id;
      string gap_message;

      if (c < 0 || c >= NUM_CLASS || rn < 0 || rn >= NUM_RN || p < 0 || p >= NUM_PART)
        return $sformatf("grant fields out of range: class %0d rn %0d part %0d", c, rn, p);
      snapshot_admission();
      if (!adm[c][p])
        return $sformatf("grant to class %0d partition %0d which is not admissible", c, p);
      if (!offers_known) return $sformatf("grant in cycle %0d without the offers of the cycle before", now);
      find_offers();
      index = -1;
      foreach (queue[rn][c][i]) begin
        if (queue[rn][c][i].part == p) begin
          index = i;
          break;
        end
      end
      if (index < 0)
        return $sformatf("grant to rn %0d class %0d partition %0d with no waiting retry", rn, c, p);
      if (order_check && offer_index[c][rn] != index)
        return $sformatf("grant to rn %0d class %0d partition %0d, which it does not offer", rn, c, p);

      // Order
      strict_grants++;
      if (order_check) begin
        if (pick_class(pick_state, class_has) != c)
          return $sformatf("grant to class %0d, expected class %0d", c, pick_class(pick_state, class_has));
        expect_rn = pick_requester(c);
        if (expect_rn != rn)
          return $sformatf("grant in class %0d to rn %0d partition %0d, expected rn %0d", c, rn, p,
                           expect_rn);
      end

      // Starvation segments and gaps between grants of a class
      count_segments(c, rn, p, index);
      gap_message = count_class_gaps(c);
      if (class_grants[c] - queue[rn][c][index].class_stamp > worst_retry_wait)
        worst_retry_wait = class_grants[c] - queue[rn][c][index].class_stamp;
      granted_cycle[c][rn] = now;
      granted_uid[c][rn] = queue[rn][c][index].uid;
      queue[rn][c].delete(index);
      skips[rn][c] = (index == 0) ? 0 : ((skips[rn][c] < BYPASS_GRANTS) ? skips[rn][c] + 1 : BYPASS_GRANTS);

      id = highest_free();
      free_id[id] = 0;
      held[id] = 1;
      held_rn[id] = rn;
      held_class[id] = c;
      held_part[id] = p;
      held_below_min[id] = used[p] < min_quota[p];
      used[p]++;

      // Order and class picks
      foreach (order[c][k]) begin
        if (order[c][k] == rn) begin
          order[c].delete(k);
          break;
        end
      end
      order[c].push_back(rn);
      count_class_grant(pick_state, c, class_has);
      take(c, p);
      class_grants[c]++;
      grants++;
      return gap_message;
    endfunction

    // Open segments, checked like closed ones at the end of a test
    function void close_segments();
      for (int r = 0; r < NUM_RN; r++)
      for (int c = 0; c < NUM_CLASS; c++)
      foreach (queue[r][c][i]) end_segment(segment_mode(r, c, i), queue[r][c][i].segment);
    endfunction

    function string retire(int id, int p);
      if (id < 0 || id >= NUM_REQ_ID || free_id[id] || held[id])
        return $sformatf("retire of ID %0d which is not in use", id);
      free_id[id] = 1;
      used[p]--;
      return "";
    endfunction

    function void dump(int c);
      $display("model at %0d: shared %0d pool %0d free %0d pause %0d..%0d, class pick %p", now,
               shared_in_use(), pool(), free_count(), pause_from, pause_until, pick_state);
      $display("  order of class %0d: %p", c, order[c]);
      for (int p = 0; p < NUM_PART; p++)
      $display(
          "  part %0d used %0d min %0d max %0d adm %0d capped %0d turn %0d debt %0d",
          p,
          used[p],
          min_quota[p],
          max_quota[p],
          adm[c][p],
          capped_now[p],
          turn[p],
          debt[p]
      );
      for (int r = 0; r < NUM_RN; r++)
      foreach (queue[r][c][i])
      $display(
          "  rn %0d entry %0d part %0d uid %0d offered %0d skips %0d",
          r,
          i,
          queue[r][c][i].part,
          queue[r][c][i].uid,
          offer(c, r) == i,
          skips[r][c]
      );
    endfunction

    function int waiting_total();
      int n = 0;
      for (int r = 0; r < NUM_RN; r++) for (int c = 0; c < NUM_CLASS; c++) n += queue[r][c].size();
      return n;
    endfunction

  endclass

endpackage

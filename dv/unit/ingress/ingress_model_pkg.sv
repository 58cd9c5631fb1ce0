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

  // A waiting retry. The wait counts are those of the Starvation section:
  // `shared` for the wait up to the requester's next grant of the class and
  // partition, `class_stamp` for the wait until the grant spent on it.
  typedef struct {
    int part;
    int uid;
    int shared;
    bit served;
    int class_stamp;
  } retry_t;

  class ingress_model;
    // Configuration as seen by the ingress
    int min_quota[NUM_PART];
    int max_quota[NUM_PART];
    int next_min[NUM_PART];
    int min_due;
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
    int current_class;
    int turn;
    int skipped[NUM_CLASS];
    int class_next[NUM_CLASS];
    int part_next[NUM_CLASS][NUM_PART];

    // Retries each queue could offer, in queue order, as seen in the previous
    // cycle and in this one
    int offer_list[NUM_CLASS][NUM_RN][$];
    int offer_list_now[NUM_CLASS][NUM_RN][$];
    bit offers_known;
    int now;

    // Measurements
    int class_grants[NUM_CLASS];
    int counted_grants[NUM_CLASS][NUM_PART];
    int worst_wait;
    int worst_retry_wait;
    int strict_grants;
    int grants;
    int hits[string];

    function new();
      reset_state();
    endfunction

    function void reset_state();
      for (int p = 0; p < NUM_PART; p++) begin
        min_quota[p] = 0;
        max_quota[p] = NUM_REQ_ID;
        next_min[p] = 0;
        used[p] = 0;
      end
      min_due = -1;
      pause_from = -1;
      pause_until = -1;
      for (int i = 0; i < NUM_REQ_ID; i++) begin
        free_id[i] = 1;
        held[i] = 0;
      end
      for (int r = 0; r < NUM_RN; r++) begin
        for (int c = 0; c < NUM_CLASS; c++) begin
          queue[r][c].delete();
        end
      end
      for (int c = 0; c < NUM_CLASS; c++) begin
        class_grants[c] = 0;
        skipped[c] = 0;
        class_next[c] = 0;
        weight[c] = 1;
        for (int p = 0; p < NUM_PART; p++) begin
          part_next[c][p] = 0;
          counted_grants[c][p] = 0;
        end
        for (int r = 0; r < NUM_RN; r++) begin
          offer_list[c][r].delete();
          offer_list_now[c][r].delete();
        end
      end
      offers_known = 0;
      next_uid = 0;
      age_limit = 0;
      current_class = 0;
      turn = 0;
      worst_wait = 0;
      worst_retry_wait = 0;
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

    // A new configuration reaches the ingress in cycle `cycle`. A new maximum
    // counts from that cycle, a new minimum from the next one, and shared
    // entries are not handed out for two cycles after a minimum changes.
    function void set_quotas(int cycle, int mins[NUM_PART], int maxes[NUM_PART]);
      bit changed = 0;
      for (int p = 0; p < NUM_PART; p++) begin
        max_quota[p] = maxes[p];
        if (mins[p] != next_min[p]) changed = 1;
        next_min[p] = mins[p];
      end
      if (changed) begin
        min_due = cycle + 1;
        pause_from = cycle + 1;
        pause_until = cycle + 2;
      end
    endfunction

    // Offers are registered: the arbiter of the next cycle sees the queues
    // and quota rules 2 and 3 as they are at the start of this cycle.
    function void begin_cycle(int cycle);
      offers_known = (cycle == now + 1);
      now = cycle;
      if (min_due >= 0 && cycle >= min_due) begin
        for (int p = 0; p < NUM_PART; p++) min_quota[p] = next_min[p];
        min_due = -1;
      end
      for (int c = 0; c < NUM_CLASS; c++) begin
        for (int r = 0; r < NUM_RN; r++) begin
          offer_list[c][r] = offer_list_now[c][r];
          offer_list_now[c][r].delete();
          foreach (queue[r][c][i]) begin
            if (quota_ok(c, queue[r][c][i].part)) offer_list_now[c][r].push_back(queue[r][c][i].uid);
          end
        end
      end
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

    function bit quota_ok(int c, int p);
      if (used[p] >= max_quota[p]) return 0;
      return (used[p] < min_quota[p]) || shared_room(c);
    endfunction

    function bit admissible(int c, int p);
      return (free_count() != 0) && quota_ok(c, p);
    endfunction

    // Label of the admission case for coverage
    function string admission_case(int c, int p);
      if (free_count() == 0)
        return (used[p] < min_quota[p]) ? "retry_below_min_no_id" : "retry_no_id";
      if (used[p] >= max_quota[p]) return "retry_at_max";
      if (used[p] < min_quota[p]) return "accept_below_min";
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
        queue[rn][c].push_back('{part: p, uid: next_uid, shared: counted_grants[c][p], served: 0,
                                 class_stamp: class_grants[c]});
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

    function void end_cycle();
      foreach (released[i]) begin
        free_id[released[i]] = 1;
        used[held_part[released[i]]]--;
      end
      released.delete();
    endfunction

    // Class order: weighted round robin, with classes skipped too often first
    function int pick_class(bit has[NUM_CLASS]);
      int w;
      for (int c = NUM_CLASS - 1; c >= 0; c--) begin
        if (has[c] && age_limit != 0 && skipped[c] >= age_limit) return c;
      end
      w = (weight[current_class] == 0) ? 1 : weight[current_class];
      if (has[current_class] && turn < w) return current_class;
      for (int k = 1; k <= NUM_CLASS; k++) begin
        if (has[(current_class+k)%NUM_CLASS]) return (current_class + k) % NUM_CLASS;
      end
      return -1;
    endfunction

    bit adm[NUM_CLASS][NUM_PART];

    function void snapshot_admission();
      for (int c = 0; c < NUM_CLASS; c++)
      for (int p = 0; p < NUM_PART; p++) adm[c][p] = admissible(c, p);
    endfunction

    function int find_uid(int r, int c, int uid);
      foreach (queue[r][c][i]) if (queue[r][c][i].uid == uid) return i;
      return -1;
    endfunction

    // Offer of a requester: its oldest retry of the previous cycle's list
    // that is still waiting, which leaves out the retry granted then. Returns
    // the queue index or -1.
    function int offer(int c, int r);
      foreach (offer_list[c][r][k]) begin
        int index = find_uid(r, c, offer_list[c][r][k]);
        if (index >= 0) return index;
      end
      return -1;
    endfunction

    // Requester pick within a class: every partition exposes its first
    // offering requester from its own pointer, the class pointer picks among
    // the exposed ones
    function int pick_requester(int c, output int part);
      bit exposed[NUM_RN];
      int offer_part[NUM_RN];
      for (int r = 0; r < NUM_RN; r++) begin
        int index = offer(c, r);
        exposed[r] = 0;
        offer_part[r] = (index >= 0) ? queue[r][c][index].part : -1;
      end
      for (int p = 0; p < NUM_PART; p++) begin
        for (int k = 0; k < NUM_RN; k++) begin
          int r = (part_next[c][p] + k) % NUM_RN;
          if (offer_part[r] == p) begin
            exposed[r] = 1;
            break;
          end
        end
      end
      part = -1;
      for (int k = 0; k < NUM_RN; k++) begin
        int r = (class_next[c] + k) % NUM_RN;
        if (exposed[r]) begin
          part = offer_part[r];
          return r;
        end
      end
      return -1;
    endfunction

    // A PCrdGrant made in the current cycle. Returns an empty string when legal.
    function string grant(int c, int rn, int p);
      bit has[NUM_CLASS];
      bit offered[NUM_PART];
      int index = -1;
      int expect_part;
      int expect_rn;
      int id;

      if (c < 0 || c >= NUM_CLASS || rn < 0 || rn >= NUM_RN || p < 0 || p >= NUM_PART)
        return $sformatf("grant fields out of range: class %0d rn %0d part %0d", c, rn, p);
      snapshot_admission();
      if (!adm[c][p])
        return $sformatf("grant to class %0d partition %0d which is not admissible", c, p);
      foreach (queue[rn][c][i]) begin
        if (queue[rn][c][i].part == p) begin
          index = i;
          break;
        end
      end
      if (index < 0)
        return $sformatf("grant to rn %0d class %0d partition %0d with no waiting retry", rn, c, p);
      if (!offers_known) return $sformatf("grant in cycle %0d without the offers of the cycle before", now);

      // Order
      for (int k = 0; k < NUM_CLASS; k++) begin
        int part;
        has[k] = pick_requester(k, part) >= 0;
      end
      for (int q = 0; q < NUM_PART; q++) offered[q] = 0;
      for (int r = 0; r < NUM_RN; r++) begin
        int offered_index = offer(c, r);
        if (offered_index >= 0) offered[queue[r][c][offered_index].part] = 1;
      end
      strict_grants++;
      if (pick_class(has) != c)
        return $sformatf("grant to class %0d, expected class %0d", c, pick_class(has));
      expect_rn = pick_requester(c, expect_part);
      if (expect_rn != rn || expect_part != p)
        return $sformatf(
            "grant in class %0d to rn %0d partition %0d, expected rn %0d partition %0d",
            c,
            rn,
            p,
            expect_rn,
            expect_part
        );

      // Waits: every retry of the requester, class and partition is served,
      // and the oldest one is spent
      for (int q = 0; q < NUM_PART; q++) begin
        if (adm[c][q]) counted_grants[c][q]++;
      end
      foreach (queue[rn][c][i]) begin
        if (queue[rn][c][i].part == p && !queue[rn][c][i].served) begin
          int waited = counted_grants[c][p] - 1 - queue[rn][c][i].shared;
          if (waited > worst_wait) worst_wait = waited;
          queue[rn][c][i].served = 1;
        end
      end
      if (class_grants[c] - queue[rn][c][index].class_stamp > worst_retry_wait)
        worst_retry_wait = class_grants[c] - queue[rn][c][index].class_stamp;
      queue[rn][c].delete(index);

      id = highest_free();
      free_id[id] = 0;
      held[id] = 1;
      held_rn[id] = rn;
      held_class[id] = c;
      held_part[id] = p;
      held_below_min[id] = used[p] < min_quota[p];
      used[p]++;

      // Class turn, aging and pointers
      if (c == current_class) turn = (turn < 15) ? turn + 1 : 15;
      else begin
        current_class = c;
        turn = 1;
      end
      for (int k = 0; k < NUM_CLASS; k++) begin
        if (k == c || !has[k]) skipped[k] = 0;
        else if (skipped[k] < 255) skipped[k]++;
      end
      class_next[c] = (rn + 1) % NUM_RN;
      for (int q = 0; q < NUM_PART; q++) begin
        if (offered[q]) part_next[c][q] = (rn + 1) % NUM_RN;
      end
      class_grants[c]++;
      grants++;
      return "";
    endfunction

    function string retire(int id, int p);
      if (id < 0 || id >= NUM_REQ_ID || free_id[id] || held[id])
        return $sformatf("retire of ID %0d which is not in use", id);
      free_id[id] = 1;
      used[p]--;
      return "";
    endfunction

    function void dump(int c);
      $display("model at %0d: shared %0d pool %0d free %0d pause %0d..%0d, class pointer %0d", now,
               shared_in_use(), pool(), free_count(), pause_from, pause_until, class_next[c]);
      for (int p = 0; p < NUM_PART; p++)
      $display(
          "  part %0d used %0d min %0d max %0d adm %0d pointer %0d",
          p,
          used[p],
          min_quota[p],
          max_quota[p],
          adm[c][p],
          part_next[c][p]
      );
      for (int r = 0; r < NUM_RN; r++)
      foreach (queue[r][c][i])
      $display(
          "  rn %0d entry %0d part %0d uid %0d offered %0d",
          r,
          i,
          queue[r][c][i].part,
          queue[r][c][i].uid,
          offer(c, r) == i
      );
    endfunction

    function int waiting_total();
      int n = 0;
      for (int r = 0; r < NUM_RN; r++) for (int c = 0; c < NUM_CLASS; c++) n += queue[r][c].size();
      return n;
    endfunction

  endclass

endpackage

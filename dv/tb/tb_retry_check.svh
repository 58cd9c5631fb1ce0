// Retry queues as the home keeps them, rebuilt from RetryAck and PCrdGrant
class tb_retry_check;
  // Younger retries a requester may be granted ahead of its oldest retry of a class
  localparam int BYPASS_GRANTS = 1;

  // IDs of a held partition that other classes may take between two grants of a waiting class
  localparam int SHARE_BOUND = 3;

  // Cycles in a row without an offer of the waiting class after which the turn of a capped
  // partition moves on
  localparam int TURN_LAPSE = 16;

  // A stretch without an offer is measured between a RetryAck and a PCrdGrant as seen at the
  // requesters. Both leave through one TXRSP queue, which other responses can hold for a few
  // cycles, and a retry reaches the offers two cycles after its RetryAck, so we accept a stretch
  // this much shorter than TURN_LAPSE as a possible lapse.
  localparam int LAPSE_SLACK = 4;

  typedef struct {
    int part;
    longint stamp;
    longint ack_cycle;
    int txn;
    bit held;
    longint debt_mark;
    longint segment;
    longint segment_class;
    int segment_rule;
    int segments;
    longint cross_mark;
    int cross_bound;
  } waiting_t;

  static waiting_t waiting[NUM_RN][NUM_CLASS][$];
  static longint class_grants[NUM_CLASS];
  static longint all_grants;

  // Pick of the class. While a class has a waiting retry of a partition that runs freely, the
  // grants of other classes from its RetryAck, or from the last grant of the class after it, to
  // the next grant of the class are bounded by the age limit, or by the other classes' weights
  // when aging is off. The class registers are followed from the APB writes of the test, and a
  // wait that saw a register change is held to the larger bound.
  localparam int CLASS_WEIGHT_RESET = 'h1111;
  localparam int CLASS_AGE_LIMIT_RESET = 16;
  localparam int CLASS_LAG = 2;
  static int class_weight = CLASS_WEIGHT_RESET;
  static int class_age_limit = CLASS_AGE_LIMIT_RESET;
  static longint cross_grant_mark[NUM_CLASS];
  static int cross_grant_bound[NUM_CLASS];
  static bit cross_over[NUM_CLASS];

  // A full shared pool holds back every partition at or above its minimum for classes 0 to 2,
  // and the tests cannot mark it held. We bound the shared entries in use from above by the
  // reference model's requests, transactions and credits. While the pool may be full, the waits
  // of classes 0 to 2 start again, and a grant seen within POOL_LEAD cycles after it does not
  // count against them. The lead covers the decision of the grant before its PCrdGrant reaches
  // the requester.
  localparam int SHARED_IDS = 84;
  localparam int POOL_LEAD = 32;
  static int quota_min[NUM_PART];
  static longint pool_full_cycle;
  static longint excused_grants[NUM_CLASS];
  static longint pool_excused;
  static longint cross_late;
  static string first_cross_late;

  // The bound across classes as a held check, which finish_test reports after its other checks
  static function string cross_miss();
    return $sformatf("%0d waits for a grant of the class exceeded their bound across classes, the first: %s",
                     cross_late, first_cross_late);
  endfunction

  // Grants of a class to a requester spent on younger retries while its oldest one waits
  static int bypass[NUM_RN][NUM_CLASS];

  // Partitions a test holds back on purpose, at their maximum quota or behind a full shared pool
  static bit capped[NUM_PART];
  static bit pool_held[NUM_PART];

  // Partitions that may be in memory debt, with a count of the periods so far
  static bit in_debt[NUM_PART];
  static longint debt_periods[NUM_PART];

  // Requester that breaks the retry rule on purpose, -1 for none
  static int rule_breaker = -1;
  static int breaches[NUM_RN];
  static int breach_txn = -1;

  // Waits in grants, each segment checked against 64. A segment runs from the RetryAck, or
  // from a grant to the requester spent on an older retry of the class, to the next grant to
  // the requester spent on this retry or an older one. It counts every grant of the class for a
  // partition that runs freely, and only grants of the held partition to other requesters when
  // the retry's partition is held or the requester waits on its own oldest retry in a held
  // partition (its bypass grants spent). The charged wait runs from the RetryAck to the grant
  // spent on the retry, over all grants of the class, and has no target.
  localparam int RULE_FREE = 0;
  localparam int RULE_HELD = 1;
  localparam int RULE_HOLD = 2;

  typedef struct {
    longint worst;
    longint count;
    longint worst_held;
    longint count_held;
    longint worst_hold;
    longint count_hold;
    longint worst_held_class;
    longint worst_charged;
    longint count_charged;
    longint worst_taken;
    longint count_taken;
    longint worst_cross;
    longint count_cross;
    int cross_target;
  } stats_t;

  // Whole run, and since the test last cleared them
  static stats_t run_stats[NUM_CLASS];
  static stats_t stats[NUM_CLASS];
  static longint late;
  static string first_late;

  // Sharing of partitions at their maximum between classes: while class c has retries of
  // partition p waiting, the IDs of p taken by other classes since c's last grant of p. A full
  // shared pool is not shared out, so partitions held only by the pool are left out.
  static int waiting_in[NUM_CLASS][NUM_PART];
  static longint share_start[NUM_CLASS][NUM_PART];
  static longint taken[NUM_CLASS][NUM_PART];
  static longint unsure_takes;
  static longint overtaken;
  static string first_overtaken;

  // A capped partition's turn holds the bound only while the waiting class offers the
  // partition. From the ports we know that a requester offers its retry of p whenever that retry
  // is its oldest of the class and p passes the rules, and we cannot tell whether a requester
  // whose oldest retry lies in another partition offers p. A stretch in which no requester has
  // its oldest retry of the class in p may therefore leave the class without an offer, and once
  // it has lasted TURN_LAPSE cycles the turn may have moved on. Other classes can then take IDs
  // without bound until the stretch ends, so the count starts again at its end.
  static longint gap_start[NUM_CLASS][NUM_PART];
  static string gap_holders[NUM_CLASS][NUM_PART];
  static longint count_from[NUM_CLASS][NUM_PART];
  static longint raw_taken[NUM_CLASS][NUM_PART];
  static string lapse_trace[NUM_CLASS][NUM_PART];
  static longint lapse_start[NUM_CLASS][NUM_PART];
  static longint lapse_end[NUM_CLASS][NUM_PART];
  static longint lapse_before[NUM_CLASS][NUM_PART];
  static longint lapse_takes[NUM_CLASS][NUM_PART];
  static longint lapse_count;
  static longint excused;

  // Requests sent with AllowRetry set, until their first response
  typedef struct {
    int cls;
    int part;
    longint sent;
  } pending_t;
  static pending_t pending[NUM_RN][int];

  // Set by a test that prints its own starvation figures, which then get only the worst wait
  static bit printed;

  // RetryAck and PCrdGrant in TXRSP order, kept while a test asks for them
  typedef struct {
    longint cycle;
    bit grant;
    int rn;
    int cls;
    int part;
  } event_t;
  static bit log_on;
  static event_t log[$];

  // A reset ends every wait, so the waits still open are checked before the queues go
  static function void reset_rn(int rn);
    if (rn == 0) begin
      close_open_waits();
      for (int r = 0; r < NUM_RN; r++)
        for (int c = 0; c < NUM_CLASS; c++) begin
          waiting[r][c].delete();
          bypass[r][c] = 0;
        end
      all_grants = 0;
      pool_full_cycle = -1;
      for (int p = 0; p < NUM_PART; p++) quota_min[p] = 0;
      class_weight = CLASS_WEIGHT_RESET;
      class_age_limit = CLASS_AGE_LIMIT_RESET;
      for (int c = 0; c < NUM_CLASS; c++) begin
        class_grants[c] = 0;
        cross_grant_mark[c] = 0;
        excused_grants[c] = 0;
        cross_over[c] = 0;
        cross_grant_bound[c] = class_bound(c);
        for (int p = 0; p < NUM_PART; p++) begin
          waiting_in[c][p] = 0;
          taken[c][p] = 0;
          raw_taken[c][p] = 0;
          gap_start[c][p] = -1;
          lapse_trace[c][p] = "";
          lapse_start[c][p] = -1;
        end
      end
      for (int p = 0; p < NUM_PART; p++) begin
        capped[p] = 0;
        pool_held[p] = 0;
        in_debt[p] = 0;
      end
      rule_breaker = -1;
      breach_txn = -1;
      clear_stats();
    end
    pending[rn].delete();
    breaches[rn] = 0;
  endfunction

  static function void clear_stats();
    for (int c = 0; c < NUM_CLASS; c++) stats[c] = '{default: 0};
  endfunction

  static function bit held(int part);
    return capped[part] || pool_held[part] || in_debt[part];
  endfunction

  static function void set_debt(int part, bit debt);
    if (debt && !in_debt[part]) debt_periods[part]++;
    in_debt[part] = debt;
  endfunction

  // A retry whose partition was held at any time of its wait is measured by the held rule
  static function bit held_wait(waiting_t w);
    return w.held || held(w.part) || debt_periods[w.part] != w.debt_mark;
  endfunction

  // Rule of a retry's segment, with the requester's state before the next grant
  static function int rule_of(int rn, int cls, int at);
    if (at != 0 && held_wait(waiting[rn][cls][0]) && bypass[rn][cls] >= BYPASS_GRANTS) return RULE_HOLD;
    if (held_wait(waiting[rn][cls][at])) return RULE_HELD;
    return RULE_FREE;
  endfunction

  // Partition whose grants a held segment counts
  static function int rule_part(int rn, int cls, int at);
    return rule_of(rn, cls, at) == RULE_HOLD ? waiting[rn][cls][0].part : waiting[rn][cls][at].part;
  endfunction

  // A RetryAck beyond the queue depth means the requester broke the retry rule
  static function void retry_ack(int rn, int cls, int part, int txn);
    waiting_t w;
    pending[rn].delete(txn);
    if (waiting[rn][cls].size() >= RETRY_DEPTH) begin
      breaches[rn]++;
      breach_txn = txn;
      if (rn != rule_breaker)
        tb_ctx::fail($sformatf("requester %0d broke the retry rule: RetryAck for TxnID 0x%03h with %0d retries of class %0d already waiting",
                               rn, txn, RETRY_DEPTH, cls));
      return;
    end
    w.part = part;
    w.stamp = class_grants[cls];
    w.ack_cycle = tb_ctx::cycle;
    w.txn = txn;
    w.held = held(part);
    w.debt_mark = debt_periods[part];
    w.segment = 0;
    w.segment_class = 0;
    w.segment_rule = RULE_FREE;
    w.segments = 0;
    w.cross_mark = other_grants(cls);
    w.cross_bound = class_bound(cls);
    waiting[rn][cls].push_back(w);
    if (waiting_in[cls][part] == 0) begin
      share_start[cls][part] = tb_ctx::cycle;
      count_from[cls][part] = tb_ctx::cycle;
      taken[cls][part] = 0;
      raw_taken[cls][part] = 0;
      lapse_trace[cls][part] = "";
    end
    waiting_in[cls][part]++;
    update_gaps(cls);
    if (log_on) log.push_back('{tb_ctx::cycle, 1'b0, rn, cls, part});
  endfunction

  static function void note_late(int rn, int cls, waiting_t w, string measure);
    if (late == 0)
      first_late = $sformatf("requester %0d TxnID 0x%03h class %0d partition %0d, retried in cycle %0d, waited %0d %s in its segment %0d",
                             rn, w.txn, cls, w.part, w.ack_cycle, w.segment, measure, w.segments + 1);
    late++;
  endfunction

  // A segment ends, at a grant to its requester or as an open wait
  static function void end_segment(int rn, int cls, int at);
    waiting_t w = waiting[rn][cls][at];
    tb_ctx::checks++;
    case (w.segment_rule)
      RULE_FREE: begin
        run_stats[cls].count++;
        stats[cls].count++;
        if (w.segment > run_stats[cls].worst) run_stats[cls].worst = w.segment;
        if (w.segment > stats[cls].worst) stats[cls].worst = w.segment;
        if (w.segment > 64) note_late(rn, cls, w, "grants of its class");
      end
      RULE_HELD: begin
        run_stats[cls].count_held++;
        stats[cls].count_held++;
        if (w.segment > run_stats[cls].worst_held) run_stats[cls].worst_held = w.segment;
        if (w.segment > stats[cls].worst_held) stats[cls].worst_held = w.segment;
        if (w.segment > 64)
          note_late(rn, cls, w, $sformatf("grants of its class and held partition to other requesters (%0d grants of the class)",
                                          w.segment_class));
      end
      default: begin
        run_stats[cls].count_hold++;
        stats[cls].count_hold++;
        if (w.segment > run_stats[cls].worst_hold) run_stats[cls].worst_hold = w.segment;
        if (w.segment > stats[cls].worst_hold) stats[cls].worst_hold = w.segment;
        if (w.segment > 64)
          note_late(rn, cls, w, $sformatf("grants to other requesters of the held partition of its requester's oldest retry (%0d grants of the class)",
                                          w.segment_class));
      end
    endcase
    if (w.segment_rule != RULE_FREE) begin
      if (w.segment_class > run_stats[cls].worst_held_class) run_stats[cls].worst_held_class = w.segment_class;
      if (w.segment_class > stats[cls].worst_held_class) stats[cls].worst_held_class = w.segment_class;
    end
    waiting[rn][cls][at].segment = 0;
    waiting[rn][cls][at].segment_class = 0;
    waiting[rn][cls][at].segment_rule = RULE_FREE;
    waiting[rn][cls][at].segments++;
  endfunction

  // A wait for a share of a held partition ends at a grant of it to the waiting class, when the
  // class has no retry of it left, or as an open wait
  static function void end_share(int cls, int part);
    flush_lapse(cls, part);
    if (raw_taken[cls][part] > SHARE_BOUND && taken[cls][part] <= SHARE_BOUND) begin
      excused++;
      $display("retry sharing: other classes took %0d IDs of partition %0d from cycle %0d to cycle %0d while class %0d waited, %0d after its turn last may have lapsed; stretches without an oldest retry of class %0d in partition %0d:%s",
               raw_taken[cls][part], part, share_start[cls][part], tb_ctx::cycle, cls, taken[cls][part], cls, part,
               lapse_trace[cls][part]);
    end
    tb_ctx::checks++;
    run_stats[cls].count_taken++;
    stats[cls].count_taken++;
    if (taken[cls][part] > run_stats[cls].worst_taken) run_stats[cls].worst_taken = taken[cls][part];
    if (taken[cls][part] > stats[cls].worst_taken) stats[cls].worst_taken = taken[cls][part];
    if (taken[cls][part] > SHARE_BOUND) begin
      if (overtaken == 0)
        first_overtaken = $sformatf("other classes took %0d IDs of partition %0d from cycle %0d to cycle %0d while class %0d had retries of it waiting and offered it (%0d in all from cycle %0d, stretches without an oldest retry of it:%s)",
                                    taken[cls][part], part, count_from[cls][part], tb_ctx::cycle, cls,
                                    raw_taken[cls][part], share_start[cls][part], lapse_trace[cls][part]);
      overtaken++;
    end
    share_start[cls][part] = tb_ctx::cycle;
    count_from[cls][part] = tb_ctx::cycle;
    taken[cls][part] = 0;
    raw_taken[cls][part] = 0;
    lapse_trace[cls][part] = "";

    // The grant shows an offer of the class in the partition
    if (gap_start[cls][part] >= 0) begin
      flush_lapse(cls, part);
      gap_start[cls][part] = tb_ctx::cycle;
      gap_holders[cls][part] = holders(cls, part);
    end
  endfunction

  // Whether some requester's oldest retry of the class lies in the partition
  static function bit oldest_in(int cls, int part);
    for (int r = 0; r < NUM_RN; r++)
      if (waiting[r][cls].size() != 0 && waiting[r][cls][0].part == part) return 1;
    return 0;
  endfunction

  // Partitions of the oldest retries of the requesters waiting in a partition, marked with a plus
  // where the requester has spent its skips and offers only that oldest retry
  static function string holders(int cls, int part);
    string text = "";
    for (int r = 0; r < NUM_RN; r++)
      foreach (waiting[r][cls][i])
        if (waiting[r][cls][i].part == part) begin
          text = {text, $sformatf(" %0d:%0d%s", r, waiting[r][cls][0].part, bypass[r][cls] >= BYPASS_GRANTS ? "+" : "")};
          break;
        end
    return text;
  endfunction

  // The count of a waiting class starts again where its turn may have lapsed. Each stretch is
  // traced once, with the IDs counted before it and those taken during it.
  static function void lapse(int cls, int part, longint at);
    if (lapse_start[cls][part] != gap_start[cls][part]) begin
      flush_lapse(cls, part);
      lapse_count++;
      lapse_start[cls][part] = gap_start[cls][part];
      lapse_before[cls][part] = taken[cls][part];
      lapse_takes[cls][part] = 0;
    end else lapse_takes[cls][part] += taken[cls][part];
    lapse_end[cls][part] = at;
    taken[cls][part] = 0;
    count_from[cls][part] = at;
  endfunction

  static function void flush_lapse(int cls, int part);
    if (lapse_start[cls][part] < 0) return;
    lapse_trace[cls][part] = {lapse_trace[cls][part],
                              $sformatf(" [cycles %0d to %0d, %0d IDs before it, %0d during it, requester:oldest partition%s]",
                                        lapse_start[cls][part], lapse_end[cls][part], lapse_before[cls][part],
                                        lapse_takes[cls][part], gap_holders[cls][part])};
    lapse_start[cls][part] = -1;
  endfunction

  static function bit gap_long(int cls, int part);
    return gap_start[cls][part] >= 0 && tb_ctx::cycle + 2 - gap_start[cls][part] >= TURN_LAPSE - LAPSE_SLACK;
  endfunction

  // Stretches without an oldest retry in a capped partition, after every change of the queues
  static function void update_gaps(int cls);
    for (int p = 0; p < NUM_PART; p++) begin
      bit open = capped[p] && waiting_in[cls][p] != 0 && !oldest_in(cls, p);
      if (open && gap_start[cls][p] < 0) begin
        gap_start[cls][p] = tb_ctx::cycle;
        gap_holders[cls][p] = holders(cls, p);
      end
      if (!open && gap_start[cls][p] >= 0) begin
        if (gap_long(cls, p) && waiting_in[cls][p] != 0) lapse(cls, p, tb_ctx::cycle);
        flush_lapse(cls, p);
        gap_start[cls][p] = -1;
      end
    end
  endfunction

  // An ID taken by one class counts against every other class waiting in the partition
  static function void take_share(int cls, int part);
    if (!capped[part]) return;
    for (int c = 0; c < NUM_CLASS; c++)
      if (c != cls && waiting_in[c][part] != 0) count_take(c, part);
  endfunction

  static function void count_take(int cls, int part);
    if (gap_long(cls, part)) lapse(cls, part, tb_ctx::cycle);
    taken[cls][part]++;
    raw_taken[cls][part]++;
  endfunction

  static function longint other_grants(int cls);
    return all_grants - class_grants[cls] - excused_grants[cls];
  endfunction

  static function void sample_pool();
    bit [127:0] mins = '0;
    int pool = SHARED_IDS;
    for (int p = 0; p < NUM_PART; p++) begin
      mins[8*p+:8] = 8'(quota_min[p]);
      pool -= quota_min[p];
    end
    if (cm_shared_upper(mins) < pool) return;
    pool_full_cycle = tb_ctx::cycle;

    // A full pool holds back every partition of classes 0 to 2, which then have no offer and
    // may miss their turn in the round robin, so their waits across classes start again
    for (int c = 0; c < NUM_CLASS - 1; c++) begin
      cross_grant_mark[c] = other_grants(c);
      cross_grant_bound[c] = class_bound(c);
      for (int r = 0; r < NUM_RN; r++)
        foreach (waiting[r][c][i]) begin
          waiting[r][c][i].cross_mark = other_grants(c);
          waiting[r][c][i].cross_bound = class_bound(c);
        end
    end
  endfunction

  static function int class_bound(int cls);
    int sum = 0;
    if (class_age_limit != 0) return class_age_limit + 3 + CLASS_LAG;
    for (int c = 0; c < NUM_CLASS; c++)
      if (c != cls) begin
        int weight = (class_weight >> (4 * c)) & 'hf;
        sum += weight == 0 ? 1 : weight;
      end
    return sum + CLASS_LAG;
  endfunction

  // A write that changes the class registers adds the bound of the new settings to every
  // wait already open, as the Starvation section gives it
  static function void class_regs_written(int weight, int limit);
    if ((weight & 'hffff) == class_weight && (limit & 'hff) == class_age_limit) return;
    class_weight = weight & 'hffff;
    class_age_limit = limit & 'hff;
    for (int c = 0; c < NUM_CLASS; c++) begin
      int bound = class_bound(c);
      cross_grant_bound[c] += bound;
      for (int r = 0; r < NUM_RN; r++)
        foreach (waiting[r][c][i]) waiting[r][c][i].cross_bound += bound;
    end
  endfunction

  // Longest wait of the class for its next grant over its retries of freely running partitions,
  // with the bound of that wait and whether any wait is past its own bound. Returns 0 when no
  // such retry waits. A requester that offers only its oldest retry, held in its partition,
  // may leave the class without an offer, so its younger retries are left out too.
  static function bit cross_window(int cls, output longint worst, output int bound, output bit over);
    bit any = 0;
    worst = 0;
    bound = 0;
    over = 0;
    for (int r = 0; r < NUM_RN; r++)
      foreach (waiting[r][cls][i])
        if (rule_of(r, cls, i) == RULE_FREE) begin
          bit from_grant = cross_grant_mark[cls] >= waiting[r][cls][i].cross_mark;
          longint start = from_grant ? cross_grant_mark[cls] : waiting[r][cls][i].cross_mark;
          int limit = from_grant ? cross_grant_bound[cls] : waiting[r][cls][i].cross_bound;
          if (!any || other_grants(cls) - start > worst) begin
            worst = other_grants(cls) - start;
            bound = limit;
          end
          if (other_grants(cls) - start > limit) over = 1;
          any = 1;
        end
    return any;
  endfunction

  static function void cross_note(int cls, longint worst, int bound);
    if (worst > run_stats[cls].worst_cross || run_stats[cls].cross_target == 0) begin
      run_stats[cls].worst_cross = worst;
      run_stats[cls].cross_target = bound;
    end
    if (worst > stats[cls].worst_cross || stats[cls].cross_target == 0) begin
      stats[cls].worst_cross = worst;
      stats[cls].cross_target = bound;
    end
  endfunction

  // Each grant of another class lengthens the wait of every class with a retry waiting, which is
  // checked at once. A grant of the class, or the end of the run, ends its wait.
  static function void cross_check(int cls, bit closing);
    longint worst;
    int bound;
    bit over;
    if (closing) cross_over[cls] = 0;
    if (!cross_window(cls, worst, bound, over)) return;
    cross_note(cls, worst, bound);
    if (over && !cross_over[cls] && !closing) begin
      cross_over[cls] = 1;
      if (cross_late == 0)
        first_cross_late = $sformatf("class %0d saw %0d PCrdGrants of other classes without one of its own (bound %0d with CLASS_WEIGHT 0x%04h CLASS_AGE_LIMIT %0d), at the grant in cycle %0d",
                                     cls, worst, bound, class_weight, class_age_limit, tb_ctx::cycle);
      cross_late++;
    end
    if (closing) begin
      run_stats[cls].count_cross++;
      stats[cls].count_cross++;
      tb_ctx::checks++;
    end
  endfunction

  // A grant ends the segment of the retry it is spent on and of every younger retry of its
  // requester and class, and counts towards the segments of every other retry of the class
  static function void grant(int rn, int cls, int part);
    longint waited;
    int pos = -1;
    foreach (waiting[rn][cls][i])
      if (waiting[rn][cls][i].part == part) begin
        pos = i;
        break;
      end
    if (pos < 0) begin
      tb_ctx::fail($sformatf("PCrdGrant to requester %0d for class %0d partition %0d with no retry of it waiting",
                             rn, cls, part));
      return;
    end

    // Pick of the class
    cross_check(cls, 1);
    all_grants++;
    for (int c = 0; c < NUM_CLASS; c++)
      if (c != cls && c != NUM_CLASS - 1 && pool_full_cycle >= 0 && tb_ctx::cycle - pool_full_cycle <= POOL_LEAD) begin
        excused_grants[c]++;
        pool_excused++;
      end else if (c != cls) cross_check(c, 0);

    // Segments
    for (int r = 0; r < NUM_RN; r++)
      foreach (waiting[r][cls][i]) begin
        int rule = rule_of(r, cls, i);
        waiting[r][cls][i].segment_rule = rule;
        if (r == rn && i >= pos) begin
          end_segment(r, cls, i);
          continue;
        end
        waiting[r][cls][i].segment_class++;
        if (rule == RULE_FREE || (r != rn && part == rule_part(r, cls, i))) waiting[r][cls][i].segment++;
      end
    bypass[rn][cls] = pos == 0 ? 0 : bypass[rn][cls] + 1;

    // Sharing of a held partition
    take_share(cls, part);
    if (waiting_in[cls][part] != 0 && capped[part]) end_share(cls, part);
    waiting_in[cls][part]--;
    if (waiting_in[cls][part] == 0) taken[cls][part] = 0;

    waited = class_grants[cls] - waiting[rn][cls][pos].stamp;
    waiting[rn][cls].delete(pos);
    update_gaps(cls);
    run_stats[cls].count_charged++;
    stats[cls].count_charged++;
    if (waited > run_stats[cls].worst_charged) run_stats[cls].worst_charged = waited;
    if (waited > stats[cls].worst_charged) stats[cls].worst_charged = waited;
    class_grants[cls]++;
    cross_grant_mark[cls] = other_grants(cls);
    cross_grant_bound[cls] = class_bound(cls);
    if (log_on) log.push_back('{tb_ctx::cycle, 1'b1, rn, cls, part});
    tb_ctx::checks++;
  endfunction

  // A request sent with AllowRetry set and its first response. A request accepted without a
  // credit takes an ID of its partition, and we count it against a waiting class only when its
  // send follows the start of that class's wait, since acceptance lies somewhere between the two.
  static function void sent(int rn, int txn, int cls, int part);
    pending[rn][txn] = '{cls, part, tb_ctx::cycle};
  endfunction

  static function void first_response(int rn, int txn, bit retry);
    pending_t q;
    if (!pending[rn].exists(txn)) return;
    q = pending[rn][txn];
    pending[rn].delete(txn);
    if (retry || !capped[q.part]) return;
    for (int c = 0; c < NUM_CLASS; c++)
      if (c != q.cls && waiting_in[c][q.part] != 0) begin
        if (gap_long(c, q.part)) lapse(c, q.part, tb_ctx::cycle);
        if (count_from[c][q.part] < q.sent) count_take(c, q.part);
        else unsure_takes++;
      end
  endfunction

  static function int waiting_count(int rn, int cls);
    return waiting[rn][cls].size();
  endfunction

  // Retries still waiting count with their wait so far, and so do waits for a share
  static function void close_open_waits();
    for (int c = 0; c < NUM_CLASS; c++) cross_check(c, 1);
    for (int r = 0; r < NUM_RN; r++)
      for (int c = 0; c < NUM_CLASS; c++)
        foreach (waiting[r][c][i]) begin
          waiting[r][c][i].segment_rule = rule_of(r, c, i);
          end_segment(r, c, i);
        end
    for (int c = 0; c < NUM_CLASS; c++)
      for (int p = 0; p < NUM_PART; p++)
        if (waiting_in[c][p] != 0 && capped[p]) end_share(c, p);
  endfunction

  // Starvation check of the whole run
  static function void report();
    close_open_waits();
    for (int c = 0; c < NUM_CLASS; c++)
      if (run_stats[c].count + run_stats[c].count_held + run_stats[c].count_hold != 0) begin
        if (printed)
          $display("%s %s class %0d: starvation wait %0d grants at worst over %0d segments of the run (target 64), %0d grants of other classes at worst before one of the class over %0d waits (target %0d)",
                   tb_ctx::test, tb_ctx::variant, c, worst_checked(run_stats[c]),
                   run_stats[c].count + run_stats[c].count_held + run_stats[c].count_hold,
                   run_stats[c].worst_cross, run_stats[c].count_cross,
                   run_stats[c].count_cross != 0 ? run_stats[c].cross_target : class_bound(c));
        else print(tb_ctx::test, c, run_stats[c]);
      end
    if (late != 0)
      tb_ctx::fail($sformatf("starvation: %0d wait segments exceeded 64 grants, the first: %s", late, first_late));
    if (pool_excused != 0)
      $display("retry class pick: %0d grants not counted against waiting classes 0 to 2 because the shared pool may have been full",
               pool_excused);
    if (lapse_count != 0)
      $display("retry sharing: %0d stretches of %0d cycles or more in which a waiting class had no oldest retry in a capped partition, %0d waits above %0d IDs came after such a stretch, %0d accepted requests not counted because their acceptance may precede the count",
               lapse_count, TURN_LAPSE - LAPSE_SLACK, excused, SHARE_BOUND, unsure_takes);
    if (overtaken != 0)
      tb_ctx::fail($sformatf("sharing of a partition at its maximum: %0d times other classes took more than %0d IDs between two grants of a waiting class, the first: %s",
                             overtaken, SHARE_BOUND, first_overtaken));
  endfunction

  static function longint worst_checked(stats_t s);
    longint worst = s.worst;
    if (s.worst_held > worst) worst = s.worst_held;
    if (s.worst_hold > worst) worst = s.worst_hold;
    return worst;
  endfunction

  static function void print(string label, int cls, stats_t s);
    $display("FIGURE %s %s class %0d: starvation wait %0d grants at worst over %0d segments (target 64): %0d over %0d in free partitions, %0d over %0d in held partitions, %0d over %0d behind an oldest retry in a held partition, %0d grants of the class at worst in the last two (no target), wait for the charged grant %0d at worst over %0d retries (no target), %0d grants of other classes at worst before one of the class over %0d waits (target %0d)",
             label, tb_ctx::variant, cls, worst_checked(s), s.count + s.count_held + s.count_hold, s.worst, s.count,
             s.worst_held, s.count_held, s.worst_hold, s.count_hold, s.worst_held_class, s.worst_charged,
             s.count_charged, s.worst_cross, s.count_cross, s.count_cross != 0 ? s.cross_target : class_bound(cls));
    if (s.count_taken != 0)
      $display("FIGURE %s %s class %0d: IDs of a partition at its maximum taken by other classes between two grants of it to the class, %0d at worst over %0d waits (target %0d)",
               label, tb_ctx::variant, cls, s.worst_taken, s.count_taken, SHARE_BOUND);
  endfunction
endclass

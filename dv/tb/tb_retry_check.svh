// Retry queues as the home keeps them, rebuilt from RetryAck and PCrdGrant
class tb_retry_check;
  typedef struct {
    int part;
    longint stamp;
    longint ack_cycle;
    int txn;
    bit served;
    bit held;
    longint debt_mark;
  } waiting_t;

  static waiting_t waiting[NUM_RN][NUM_CLASS][$];
  static longint class_grants[NUM_CLASS];

  // Partitions a test holds at their maximum quota on purpose
  static bit capped[NUM_PART];

  // Partitions that may be in memory debt, with a count of the periods so far
  static bit in_debt[NUM_PART];
  static longint debt_periods[NUM_PART];

  // Requester that breaks the retry rule on purpose, -1 for none
  static int rule_breaker = -1;
  static int breaches[NUM_RN];
  static int breach_txn = -1;

  // Waits in class grants. The starvation wait ends at the next grant of the class to the
  // retry's requester. The charged wait ends at the grant spent on that very retry.
  typedef struct {
    longint worst;
    longint count;
    longint worst_held;
    longint count_held;
    longint worst_charged;
    longint count_charged;
  } stats_t;

  // Whole run, and since the test last cleared them
  static stats_t run_stats[NUM_CLASS];
  static stats_t stats[NUM_CLASS];
  static longint late;
  static string first_late;

  // Set by a test that prints its own starvation figures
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

  static function void reset_rn(int rn);
    for (int c = 0; c < NUM_CLASS; c++) waiting[rn][c].delete();
    breaches[rn] = 0;
    if (rn == 0) begin
      for (int c = 0; c < NUM_CLASS; c++) class_grants[c] = 0;
      for (int p = 0; p < NUM_PART; p++) begin
        capped[p] = 0;
        in_debt[p] = 0;
      end
      rule_breaker = -1;
      breach_txn = -1;
      clear_stats();
    end
  endfunction

  static function void clear_stats();
    for (int c = 0; c < NUM_CLASS; c++) stats[c] = '{default: 0};
  endfunction

  static function bit held(int part);
    return capped[part] || in_debt[part];
  endfunction

  static function void set_debt(int part, bit debt);
    if (debt && !in_debt[part]) debt_periods[part]++;
    in_debt[part] = debt;
  endfunction

  // A RetryAck beyond the queue depth means the requester broke the retry rule
  static function void retry_ack(int rn, int cls, int part, int txn);
    waiting_t w;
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
    w.served = 0;
    w.held = held(part);
    w.debt_mark = debt_periods[part];
    waiting[rn][cls].push_back(w);
    if (log_on) log.push_back('{tb_ctx::cycle, 1'b0, rn, cls, part});
  endfunction

  // A retry whose partition was held at any time of its wait is measured apart
  static function bit excused(waiting_t w);
    return w.held || held(w.part) || debt_periods[w.part] != w.debt_mark;
  endfunction

  static function void add_wait(int rn, int cls, waiting_t w, longint waited);
    if (excused(w)) begin
      run_stats[cls].count_held++;
      stats[cls].count_held++;
      if (waited > run_stats[cls].worst_held) run_stats[cls].worst_held = waited;
      if (waited > stats[cls].worst_held) stats[cls].worst_held = waited;
      return;
    end
    run_stats[cls].count++;
    stats[cls].count++;
    if (waited > run_stats[cls].worst) run_stats[cls].worst = waited;
    if (waited > stats[cls].worst) stats[cls].worst = waited;
    if (waited > 64) begin
      if (late == 0)
        first_late = $sformatf("requester %0d TxnID 0x%03h class %0d partition %0d waited %0d grants of its class, retried in cycle %0d",
                               rn, w.txn, cls, w.part, waited, w.ack_cycle);
      late++;
    end
    tb_ctx::checks++;
  endfunction

  // A grant ends the starvation wait of every retry of its requester and class, and the home
  // charges it to the oldest waiting retry of its class and partition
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
    foreach (waiting[rn][cls][i])
      if (!waiting[rn][cls][i].served) begin
        add_wait(rn, cls, waiting[rn][cls][i], class_grants[cls] - waiting[rn][cls][i].stamp);
        waiting[rn][cls][i].served = 1;
      end

    waited = class_grants[cls] - waiting[rn][cls][pos].stamp;
    waiting[rn][cls].delete(pos);
    run_stats[cls].count_charged++;
    stats[cls].count_charged++;
    if (waited > run_stats[cls].worst_charged) run_stats[cls].worst_charged = waited;
    if (waited > stats[cls].worst_charged) stats[cls].worst_charged = waited;
    class_grants[cls]++;
    if (log_on) log.push_back('{tb_ctx::cycle, 1'b1, rn, cls, part});
    tb_ctx::checks++;
  endfunction

  static function int waiting_count(int rn, int cls);
    return waiting[rn][cls].size();
  endfunction

  // Starvation check of the whole run. Retries still waiting count with their wait so far.
  static function void report();
    for (int r = 0; r < NUM_RN; r++)
      for (int c = 0; c < NUM_CLASS; c++)
        foreach (waiting[r][c][i])
          if (!waiting[r][c][i].served) begin
            add_wait(r, c, waiting[r][c][i], class_grants[c] - waiting[r][c][i].stamp);
            waiting[r][c][i].served = 1;
          end
    if (!printed)
      for (int c = 0; c < NUM_CLASS; c++)
        if (run_stats[c].count + run_stats[c].count_held != 0) print(tb_ctx::test, c, run_stats[c]);
    if (late != 0)
      tb_ctx::fail($sformatf("starvation: %0d retries waited more than 64 grants of their class for a grant to their requester, the first: %s",
                             late, first_late));
  endfunction

  static function void print(string label, int cls, stats_t s);
    $display("FIGURE %s %s class %0d: starvation wait %0d grants at worst over %0d retries (target 64), %0d over %0d retries of held partitions (no target), wait for the charged grant %0d at worst (no target)",
             label, tb_ctx::variant, cls, s.worst, s.count, s.worst_held, s.count_held, s.worst_charged);
  endfunction
endclass

// Retry queues as the home keeps them, rebuilt from RetryAck and PCrdGrant
class tb_retry_check;
  typedef struct {
    int part;
    longint stamp;
    int txn;
  } waiting_t;

  static waiting_t waiting[NUM_RN][NUM_CLASS][$];
  static longint class_grants[NUM_CLASS];

  // Partitions a test holds at their maximum quota on purpose
  static bit capped[NUM_PART];

  // Requester that breaks the retry rule on purpose, -1 for none
  static int rule_breaker = -1;
  static int breaches[NUM_RN];
  static int breach_txn = -1;

  // Worst wait in class grants, split by whether the retry's partition is capped
  static longint worst_capped[NUM_CLASS];
  static longint worst_admissible[NUM_CLASS];
  static longint count_capped[NUM_CLASS];
  static longint count_admissible[NUM_CLASS];

  static function void reset_rn(int rn);
    for (int c = 0; c < NUM_CLASS; c++) waiting[rn][c].delete();
    breaches[rn] = 0;
    if (rn == 0) begin
      for (int c = 0; c < NUM_CLASS; c++) class_grants[c] = 0;
      for (int p = 0; p < NUM_PART; p++) capped[p] = 0;
      rule_breaker = -1;
      breach_txn = -1;
      clear_stats();
    end
  endfunction

  static function void clear_stats();
    for (int c = 0; c < NUM_CLASS; c++) begin
      worst_capped[c] = 0;
      worst_admissible[c] = 0;
      count_capped[c] = 0;
      count_admissible[c] = 0;
    end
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
    w.txn = txn;
    waiting[rn][cls].push_back(w);
  endfunction

  // The home charges a grant to the oldest waiting retry of its class and partition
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
    waited = class_grants[cls] - waiting[rn][cls][pos].stamp;
    waiting[rn][cls].delete(pos);
    class_grants[cls]++;
    if (capped[part]) begin
      count_capped[cls]++;
      if (waited > worst_capped[cls]) worst_capped[cls] = waited;
    end else begin
      count_admissible[cls]++;
      if (waited > worst_admissible[cls]) worst_admissible[cls] = waited;
    end
    tb_ctx::checks++;
  endfunction

  static function int waiting_count(int rn, int cls);
    return waiting[rn][cls].size();
  endfunction
endclass

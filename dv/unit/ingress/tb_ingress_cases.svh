// Test cases of tb_ingress

// Resume after the cycle's inputs are driven, so that a configuration change
// belongs to the cycle numbered `cycle`
task automatic next_cycle();
  @(negedge clk);
  #1;
endtask

task automatic wait_answered();
  int guard = 0;
  bit busy;
  do begin
    @(negedge clk);
    busy = send_queue.size() > 0 || pending.size() > 2;
    for (int rn = 0; rn < NUM_RN; rn++) if (sent[rn].size() > 0) busy = 1;
    if (++guard > 20000) fail("requests never answered");
  end while (busy);
  wait_cycles(4);
endtask

task automatic random_quotas(output int mins[NUM_PART], output int maxes[NUM_PART],
                             input int min_high);
  for (int p = 0; p < NUM_PART; p++) begin
    mins[p]  = urange(0, min_high);
    maxes[p] = mins[p] + urange(1, 40);
  end
endtask

task automatic quiet_requesters();
  for (int rn = 0; rn < NUM_RN; rn++) rn_active[rn] = 0;
endtask

// Credits after reset, none while the filter initializes
task automatic test_link_credits();
  int seen;
  start_test("ingress_link_credits");
  if (link_credits != 0) fail("credit returned before credits were enabled");
  for (int k = 1; k <= 30; k++) begin
    @(negedge clk);
    #3;
    seen = (k <= RXREQ_CREDITS) ? k : RXREQ_CREDITS;
    if (link_credits != seen) fail($sformatf("%0d credits after %0d cycles", link_credits, k));
  end
  issue_budget  = 200;
  issue_percent = 40;
  latency_min   = 1;
  latency_max   = 20;
  drain();
  if (issued != issue_budget) fail("not every request was issued");
  if (link_credits != RXREQ_CREDITS)
    fail($sformatf("%0d credits held after the drain", link_credits));
  end_test("");
endtask

// Transmit channel with two busy sources and sparse, then plentiful, credits
task automatic test_link_tx();
  rsp_flit_t f;
  int guard = 0;
  start_test("ingress_link_tx");
  for (int k = 0; k < 2; k++) begin
    for (int n = 0; n < 400; n++) begin
      f = '0;
      f.tgt_id = node_t'(k);
      f.txn_id = txn_t'(n);
      f.opcode = RSP_COMP;
      tx_queue[k].push_back(f);
    end
  end
  wait_cycles(10);
  if (tx_valid) fail("flit sent before any credit");
  tx_credit_percent = 20;
  tx_running = 1;
  while (tx_received < 400) begin
    @(negedge clk);
    if (++guard > 20000) fail("transmit channel stalled");
  end
  tx_credit_percent = 100;
  while (tx_received < 800) begin
    @(negedge clk);
    if (++guard > 20000) fail("transmit channel stalled");
  end
  wait_cycles(4);
  if (tx_alternations < 700) fail($sformatf("sources alternated only %0d times", tx_alternations));
  tx_running = 0;
  running = 0;
  $display("%s: passed (%0d flits, %0d source changes)", test_name, tx_received, tx_alternations);
  passed++;
endtask

// Accept and retry in every admission case
task automatic test_quota();
  int mins [NUM_PART];
  int maxes[NUM_PART];
  start_test("ingress_quota");
  for (int p = 0; p < NUM_PART; p++) begin
    mins[p]  = 0;
    maxes[p] = NUM_REQ_ID;
  end
  mins[0]  = 8;
  maxes[0] = 12;
  maxes[1] = 4;
  mins[2]  = 16;
  maxes[2] = 40;
  set_quotas(mins, maxes);
  for (int rn = 0; rn < NUM_RN; rn++) begin
    rn_part[rn]  = rn % 5;
    rn_limit[rn] = 7;
  end
  issue_budget  = 2000;
  issue_percent = 30;
  latency_min   = 150;
  latency_max   = 400;
  drain();

  // Partition 2 kept below its minimum, so IDs stay free behind the top-class entries
  for (int rn = 0; rn < NUM_RN; rn++) begin
    if (rn % 5 == 2 && rn != 2) rn_part[rn] = 3;
  end
  issue_budget = issued + 1500;
  drain();
  require_hit("accept_below_min", 10);
  require_hit("accept_shared", 10);
  require_hit("accept_top_held", 1);
  require_hit("accept_credited", 10);
  require_hit("retry_at_max", 10);
  require_hit("retry_pool_full", 10);
  require_hit("retry_top_held_full", 1);
  require_hit("retry_no_id", 1);
  require_hit("retry_behind_waiting", 10);
  end_test("");
endtask

// Quotas rewritten under traffic
task automatic test_quota_rewrite();
  int mins[NUM_PART];
  int maxes[NUM_PART];
  int next_rewrite;
  start_test("ingress_quota_rewrite");
  random_quotas(mins, maxes, 4);
  set_quotas(mins, maxes);
  for (int rn = 0; rn < NUM_RN; rn++) begin
    rn_part[rn]  = rn % 8;
    rn_limit[rn] = 7;
  end
  issue_budget  = 4000;
  issue_percent = 40;
  latency_min   = 60;
  latency_max   = 300;
  next_rewrite  = cycle + 100;
  while (issued < issue_budget) begin
    next_cycle();
    if (cycle >= next_rewrite) begin
      random_quotas(mins, maxes, 5);
      set_quotas(mins, maxes);
      next_rewrite = cycle + urange(20, 150);
    end
  end
  drain();

  // Every ID in use, then a minimum raised for an idle partition
  quiet_requesters();
  for (int p = 0; p < NUM_PART; p++) begin
    mins[p]  = 0;
    maxes[p] = NUM_REQ_ID;
  end
  next_cycle();
  set_quotas(mins, maxes);
  retire_mode = RETIRE_GATED;
  retire_gate = 0;
  wait_cycles(8);
  for (int k = 0; k < NUM_REQ_ID; k++) begin
    issue_new(k % NUM_RN, 0, (k < MIN_QUOTA_SUM_MAX) ? 0 : TOP_CLASS);
  end
  wait_answered();
  if (model.free_count() != 0) fail("IDs left free after the fill");
  mins[6] = 20;
  next_cycle();
  set_quotas(mins, maxes);
  wait_cycles(8);
  for (int rn = 0; rn < 4; rn++) issue_new(rn, 6, 1);
  wait_answered();
  retire_gate = 1;
  retire_gap  = 5;
  drain();
  if (model.used[6] != 0) fail("partition 6 still charged");

  require_hit("accept_below_min", 10);
  require_hit("accept_shared", 10);
  require_hit("retry_below_min_no_id", 4);
  require_hit("retry_quota_pause", 1);
  end_test("");
endtask

// Grant order within and across partitions
task automatic test_credit_order();
  int mins [NUM_PART];
  int maxes[NUM_PART];
  start_test("ingress_credit_order");
  for (int p = 0; p < NUM_PART; p++) begin
    mins[p]  = 0;
    maxes[p] = NUM_REQ_ID;
  end
  maxes[2] = 3;
  maxes[4] = 6;
  mins[5]  = 4;
  set_quotas(mins, maxes);
  for (int rn = 0; rn < NUM_RN; rn++) begin
    rn_part[rn]  = rn % 6;
    rn_class[rn] = 0;
    rn_limit[rn] = 6;
  end
  for (int round = 0; round < 2; round++) begin
    retire_mode   = RETIRE_GATED;
    retire_gate   = 0;
    issue_budget  = issued + 150;
    issue_percent = 40;
    while (issued < issue_budget) @(negedge clk);
    wait_answered();
    retire_gate = 1;
    retire_gap = 12;
    issue_budget = issued + 60;
    issue_percent = 1;
    drain();
  end
  if (model.strict_grants < 150)
    fail($sformatf("only %0d grants checked in order", model.strict_grants));
  // Retires are far apart here, so each grant should follow its retire by two cycles
  if (grants_two_after_retire * 10 < grants_seen * 9)
    fail($sformatf(
         "only %0d of %0d grants two cycles after a retire", grants_two_after_retire, grants_seen));
  end_test($sformatf(
           ", %0d of %0d grants two cycles after a retire", grants_two_after_retire, grants_seen));
endtask

// Class weights, then aging
task automatic test_class_aging();
  start_test("ingress_class_aging");
  for (int rn = 0; rn < NUM_RN; rn++) begin
    rn_class[rn] = rn % NUM_CLASS;
    rn_part[rn]  = (rn / NUM_CLASS) % 4;
    rn_limit[rn] = 8;
  end
  for (int round = 0; round < 2; round++) begin
    if (round == 0) set_weights(1, 2, 3, 4, 0);
    else set_weights(15, 1, 1, 1, 3);
    retire_mode   = RETIRE_GATED;
    retire_gate   = 0;
    issue_budget  = issued + 256;
    issue_percent = 50;
    while (issued < issue_budget) @(negedge clk);
    wait_answered();
    retire_gate = 1;
    retire_gap  = 12;
    drain();
  end
  if (model.strict_grants < 250)
    fail($sformatf("only %0d grants checked in order", model.strict_grants));
  end_test($sformatf(
           ", grants by class %0d %0d %0d %0d",
           class_grants[0],
           class_grants[1],
           class_grants[2],
           class_grants[3]
           ));
endtask

// Aging with every class of a test waiting in every grant. Requesters 0 to 5
// hold 48 IDs in partition 1 with class 3 requests that never retire, which
// fills the shared pool and its four top-class entries. The other requesters
// retry in partition 0, whose minimum of 40 takes the 40 IDs left, so every
// class is admissible whenever one of them retires. The first grants after
// reset must follow `expected`, worked out by hand from the Credit arbiter
// rule, and then repeat its last `period` classes.
task automatic class_age_run(int classes, int expected[$], int period, output int worst_gap);
  localparam int BLOCKERS = 6;
  localparam int GRANTS = 150;
  int mins [NUM_PART];
  int maxes[NUM_PART];
  int last_class_grant[NUM_CLASS];
  int guard;

  for (int p = 0; p < NUM_PART; p++) begin
    mins[p]  = 0;
    maxes[p] = NUM_REQ_ID;
  end
  mins[0] = 40;
  set_quotas(mins, maxes);
  enforce_wait_limit = 1;
  model.held_back[1] = 1;
  for (int rn = 0; rn < NUM_RN; rn++) begin
    rn_active[rn] = rn < BLOCKERS;
    rn_class[rn]  = (rn < BLOCKERS) ? 3 : rn % classes;
    rn_part[rn]   = (rn < BLOCKERS) ? 1 : 0;
    rn_limit[rn]  = 8;
  end
  retire_mode   = RETIRE_GATED;
  retire_gate   = 0;
  issue_budget  = 1000000;
  issue_percent = 100;

  // Blockers first, then the retrying requesters until every ID is taken
  guard = 0;
  while (live.size() < BLOCKERS * 8) begin
    next_cycle();
    if (++guard > 5000) fail($sformatf("only %0d blocking requests accepted", live.size()));
  end
  for (int rn = 0; rn < NUM_RN; rn++) rn_active[rn] = rn >= BLOCKERS;
  wait_cycles(400);
  if (model.free_count() != 0 || grant_log_class.size() != 0)
    fail($sformatf("%0d IDs free and %0d grants before the first retire", model.free_count(),
                   grant_log_class.size()));
  for (int c = 0; c < classes; c++) begin
    if (model.waiting(c, 0) == 0) fail($sformatf("class %0d has no waiting retry", c));
  end

  // One retire of partition 0 every eight cycles
  guard = 0;
  while (grant_log_class.size() < GRANTS) begin
    next_cycle();
    if (cycle % 8 == 0) retire_part_request = 0;
    if (++guard > GRANTS * 40) fail($sformatf("only %0d grants", grant_log_class.size()));
  end

  // Classes in the expected order, and the other-class grants between two
  // grants of each class
  for (int i = 0; i < GRANTS; i++) begin
    int want;
    want = (i < expected.size()) ? expected[i] :
        expected[expected.size() - period + (i - expected.size()) % period];
    if (grant_log_class[i] != want)
      fail($sformatf("grant %0d went to class %0d, expected class %0d", i, grant_log_class[i], want));
  end
  worst_gap = 0;
  for (int c = 0; c < classes; c++) last_class_grant[c] = -1;
  for (int i = 0; i < GRANTS; i++) begin
    for (int c = 0; c < classes; c++) begin
      if (grant_log_class[i] == c) last_class_grant[c] = i;
      else if (i - last_class_grant[c] > worst_gap) worst_gap = i - last_class_grant[c];
    end
  end
  if (worst_gap > model.age_limit + 3)
    fail($sformatf("a waiting class saw %0d grants of other classes, above %0d", worst_gap,
                   model.age_limit + 3));

  // Retries granted while partition 0 stays below its minimum, since the
  // retire of a blocker would let it go above and behind the full pool
  issue_budget = issued;
  guard = 0;
  do begin
    bit busy;
    next_cycle();
    if (cycle % 2 == 0) retire_part_request = 0;
    busy = model.waiting_total() > 0 || send_queue.size() > 0 || pending.size() > 2;
    for (int rn = 0; rn < NUM_RN; rn++) if (sent[rn].size() > 0) busy = 1;
    if (!busy) break;
    if (++guard > 20000) fail("retries never granted");
  end while (1);
  retire_gap = 2;
  drain();
endtask

// Limit 1 with classes 0 to 2 waiting. Classes 1 and 2 age after every grant
// to the other, and a tie of equal counts must not keep class 0 out.
task automatic test_class_age_one();
  int worst_gap;
  start_test("ingress_class_age_one");
  set_weights(13, 2, 1, 15, 1);
  class_age_run(3, '{0, 2, 1, 0}, 3, worst_gap);
  end_test($sformatf(", at most %0d grants of other classes between two of a class", worst_gap));
endtask

// Limit 2 with all four classes waiting, weights 2, 2, 2 and 4
task automatic test_class_age_two();
  int worst_gap;
  start_test("ingress_class_age_two");
  set_weights(2, 2, 2, 4, 2);
  class_age_run(4, '{0, 0, 3, 2, 1, 0, 3, 2, 1}, 4, worst_gap);
  end_test($sformatf(", at most %0d grants of other classes between two of a class", worst_gap));
endtask

// A capped partition shared by several requesters
task automatic test_capped_partition();
  int mins [NUM_PART];
  int maxes[NUM_PART];
  int low;
  int high;
  start_test("ingress_capped_partition");
  for (int p = 0; p < NUM_PART; p++) begin
    mins[p]  = 0;
    maxes[p] = NUM_REQ_ID;
  end
  maxes[1] = 2;
  set_quotas(mins, maxes);
  for (int rn = 0; rn < NUM_RN; rn++) begin
    rn_class[rn] = 0;
    rn_part[rn]  = (rn < 8) ? 1 : -1;
    if (rn >= 8) rn_part[rn] = 2 + (rn % 14);
    rn_limit[rn] = 4;
  end
  issue_budget  = 5000;
  issue_percent = 50;
  latency_min   = 20;
  latency_max   = 60;
  drain();
  low  = completed[0];
  high = completed[0];
  for (int rn = 1; rn < 8; rn++) begin
    if (completed[rn] < low) low = completed[rn];
    if (completed[rn] > high) high = completed[rn];
  end
  if (low < 10) fail($sformatf("a requester of the capped partition completed only %0d", low));
  if (high * 100 > low * 115)
    fail($sformatf("capped partition completions range from %0d to %0d", low, high));
  end_test($sformatf(", capped partition completions %0d to %0d", low, high));
endtask

// A capped partition's freed IDs rotate over its requesters while another
// partition's grants move the class pointer
task automatic test_capped_rotation();
  int mins [NUM_PART];
  int maxes[NUM_PART];
  int count[4];
  int capped_grants;
  int low;
  int high;
  start_test("ingress_capped_rotation");
  for (int p = 0; p < NUM_PART; p++) begin
    mins[p]  = 0;
    maxes[p] = NUM_REQ_ID;
  end
  maxes[1] = 2;
  maxes[2] = 20;
  set_quotas(mins, maxes);
  for (int rn = 0; rn < NUM_RN; rn++) begin
    rn_class[rn]  = 0;
    rn_part[rn]   = (rn < 4) ? 1 : 2;
    rn_limit[rn]  = 4;
    rn_active[rn] = (rn < 4) || (rn >= 8);
  end
  retire_mode   = RETIRE_GATED;
  retire_gate   = 1;
  retire_gap    = 12;
  issue_budget  = 1200;
  issue_percent = 50;
  while (issued < issue_budget) @(negedge clk);

  // Each retire frees one partition's ID alone, so partition 1 has an offer
  // only while partition 2 has none
  capped_grants = 0;
  for (int k = 0; k < 4; k++) count[k] = 0;
  foreach (grant_log_part[i]) begin
    if (grant_log_part[i] == 1) begin
      if (grant_log_rn[i] > 3) fail("partition 1 grant to a requester outside 0 to 3");
      capped_grants++;
      if (capped_grants > 4) count[grant_log_rn[i]]++;
    end
  end
  low  = count[0];
  high = count[0];
  for (int k = 1; k < 4; k++) begin
    if (count[k] < low) low = count[k];
    if (count[k] > high) high = count[k];
  end
  if (capped_grants < 40) fail($sformatf("only %0d grants in partition 1", capped_grants));
  if (high - low > 1)
    fail($sformatf("partition 1 grants by requester %0d %0d %0d %0d, not in turn", count[0],
                   count[1], count[2], count[3]));
  drain();
  end_test($sformatf(
           ", partition 1 grants by requester %0d %0d %0d %0d", count[0], count[1], count[2], count[3]
           ));
endtask

// A lone requester with two admissible retries gets back-to-back grants
task automatic test_lone_requester();
  int mins [NUM_PART];
  int maxes[NUM_PART];
  int first_grant;
  start_test("ingress_lone_requester");
  quiet_requesters();
  retire_mode = RETIRE_GATED;
  retire_gate = 0;
  wait_cycles(20);
  for (int k = 0; k < NUM_REQ_ID; k++) begin
    issue_new(k % NUM_RN, 0, (k < MIN_QUOTA_SUM_MAX) ? 0 : TOP_CLASS);
  end
  wait_answered();
  if (model.free_count() != 0) fail("IDs left free after the fill");

  // A minimum raised after the fill makes partition 4 pass its quota with
  // no ID free
  for (int p = 0; p < NUM_PART; p++) begin
    mins[p]  = (p == 4) ? 2 : 0;
    maxes[p] = NUM_REQ_ID;
  end
  next_cycle();
  set_quotas(mins, maxes);
  wait_cycles(8);
  issue_new(5, 4, 1);
  issue_new(5, 4, 1);
  wait_answered();
  if (retried[5][1][4].size() != 2) fail("expected two retries from requester 5");
  wait_cycles(10);

  // Two retires in consecutive cycles
  first_grant = grant_cycles.size();
  retire_cycles.delete();
  next_cycle();
  retire_part_request = 0;
  next_cycle();
  retire_part_request = 0;
  wait_answered();
  wait_cycles(10);
  if (grant_cycles.size() != first_grant + 2 || retire_cycles.size() != 2)
    fail($sformatf("%0d grants after %0d retires", grant_cycles.size() - first_grant,
                   retire_cycles.size()));
  if (grant_cycles[first_grant+1] != grant_cycles[first_grant] + 1)
    fail($sformatf("grants in cycles %0d and %0d, not back to back", grant_cycles[first_grant],
                   grant_cycles[first_grant+1]));
  // Partition 4 already passes its quota, so the freed ID is granted in the
  // cycle after the retire
  if (grant_cycles[first_grant] - retire_cycles[0] != 1)
    fail($sformatf("first grant %0d cycles after its retire", grant_cycles[first_grant] -
                                                              retire_cycles[0]));
  if (grant_log_rn[$] != 5 || grant_log_rn[$-1] != 5) fail("grants not to requester 5");
  retire_gate = 1;
  retire_gap  = 2;
  drain();
  end_test("");
endtask

// Grant order from the pointers' reset value, after a reset in mid-traffic
task automatic test_reset_first_grant();
  int want_class[4] = '{1, 2, 1, 1};
  int want_rn[4] = '{9, 3, 13, 20};
  int want_part[4] = '{7, 5, 6, 6};
  int mins[NUM_PART];
  int maxes[NUM_PART];
  start_test("ingress_reset_first_grant");
  for (int rn = 0; rn < NUM_RN; rn++) rn_limit[rn] = 8;
  issue_budget  = 3000;
  issue_percent = 60;
  latency_min   = 40;
  latency_max   = 200;
  while (issued < 2000) @(negedge clk);
  if (model.grants < 20) fail($sformatf("only %0d grants before the reset", model.grants));
  $display("ingress_reset_first_grant: reset after %0d grants", model.grants);

  start_test("ingress_reset_first_grant");
  quiet_requesters();
  retire_mode = RETIRE_GATED;
  retire_gate = 0;
  wait_cycles(20);
  for (int k = 0; k < NUM_REQ_ID; k++) begin
    issue_new(k % NUM_RN, 0, (k < MIN_QUOTA_SUM_MAX) ? 0 : TOP_CLASS);
  end
  wait_answered();
  if (model.free_count() != 0) fail("IDs left free after the fill");
  for (int p = 0; p < NUM_PART; p++) begin
    mins[p]  = (p >= 5 && p <= 7) ? 2 : 0;
    maxes[p] = NUM_REQ_ID;
  end
  next_cycle();
  set_quotas(mins, maxes);
  wait_cycles(8);
  issue_new(20, 6, 1);
  issue_new(3, 5, 2);
  issue_new(13, 6, 1);
  issue_new(9, 7, 1);
  wait_answered();
  for (int k = 0; k < 4; k++) begin
    retire_part_request = 0;
    wait_answered();
    wait_cycles(6);
    if (grant_log_rn.size() != k + 1) fail($sformatf("%0d grants after %0d retires",
                                                     grant_log_rn.size(), k + 1));
    if (grant_log_class[k] != want_class[k] || grant_log_rn[k] != want_rn[k] ||
        grant_log_part[k] != want_part[k])
      fail($sformatf(
           "grant %0d to class %0d requester %0d partition %0d, expected class %0d requester %0d partition %0d",
           k,
           grant_log_class[k],
           grant_log_rn[k],
           grant_log_part[k],
           want_class[k],
           want_rn[k],
           want_part[k]
           ));
  end
  retire_gate = 1;
  retire_gap  = 2;
  drain();
  end_test("");
endtask

// Retries of one requester in two partitions
task automatic test_mixed_partition_retry();
  int mins [NUM_PART];
  int maxes[NUM_PART];
  start_test("ingress_mixed_partition_retry");
  quiet_requesters();
  for (int p = 0; p < NUM_PART; p++) begin
    mins[p]  = 0;
    maxes[p] = NUM_REQ_ID;
  end
  maxes[3] = 2;
  set_quotas(mins, maxes);
  retire_mode = RETIRE_GATED;
  retire_gate = 0;
  wait_cycles(20);
  issue_new(7, 3, 0);
  issue_new(7, 3, 0);
  wait_answered();
  for (int k = 0; k < MIN_QUOTA_SUM_MAX - 2; k++) issue_new(k / 4, 0, 0);
  wait_answered();
  if (model.shared_in_use() != MIN_QUOTA_SUM_MAX) fail("shared entries not all in use");
  issue_new(7, 3, 0);
  issue_new(7, 5, 0);
  issue_new(7, 3, 0);
  wait_answered();
  if (retried[7][0][3].size() != 2 || retried[7][0][5].size() != 1) fail("expected three retries");

  retire_part_request = 0;
  wait_answered();
  wait_cycles(20);
  if (grant_log_rn.size() != 1 || grant_log_rn[0] != 7 || grant_log_part[0] != 5)
    fail("first grant not to requester 7 in partition 5");
  if (model.used[5] != 1 || model.used[3] != 2)
    fail("partition 5 retry not charged to partition 5");

  retire_part_request = 3;
  wait_answered();
  wait_cycles(20);
  retire_part_request = 3;
  wait_answered();
  wait_cycles(20);
  if (grant_log_rn.size() != 3 || grant_log_part[1] != 3 || grant_log_part[2] != 3)
    fail("partition 3 retries not granted after its trackers retired");
  drain();
  end_test("");
endtask

// One partition with many retries against fifteen with few
task automatic test_starvation_partitions();
  start_test("ingress_starvation_partitions");
  enforce_wait_limit = 1;
  for (int rn = 0; rn < NUM_RN; rn++) begin
    rn_class[rn] = 0;
    rn_part[rn]  = (rn <= 16) ? 0 : rn - 16;
    rn_limit[rn] = 4;
  end
  issue_budget  = 8000;
  issue_percent = 60;
  latency_min   = 40;
  latency_max   = 120;
  drain();
  if (model.grants < 1000) fail($sformatf("only %0d grants", model.grants));
  $display(
      "ingress_starvation_partitions: worst wait %0d grants in class (limit %0d), worst per-retry wait %0d (no limit)",
      model.worst_wait, WAIT_LIMIT, model.worst_retry_wait);
  end_test("");
endtask

// Credits handed back, with and without a credit to hand back
task automatic test_pcrd_return();
  int next_bogus;
  start_test("ingress_pcrd_return");
  for (int rn = 0; rn < NUM_RN; rn++) begin
    rn_class[rn] = rn % 2;
    rn_part[rn]  = rn % 3;
    rn_limit[rn] = 5;
  end
  return_percent = 30;
  issue_budget = 3000;
  issue_percent = 40;
  latency_min = 40;
  latency_max = 160;
  next_bogus = cycle + 50;
  while (issued < issue_budget) begin
    next_cycle();
    if (cycle >= next_bogus) begin
      req_flit_t r = '0;
      int rn = urange(0, NUM_RN + 8);
      r.tgt_id = HOME_NID;
      r.src_id = RN_BASE + node_t'(rn);
      r.opcode = REQ_PCRD_RETURN;
      r.pcrd_type = class_t'(urange(2, 3));
      r.part_id = part_t'(urange(0, NUM_PART - 1));
      issue(r);
      next_bogus = cycle + urange(20, 80);
    end
  end
  drain();
  require_hit("credit_return", 20);
  require_hit("credit_return_dropped", 5);
  end_test("");
endtask

// Malformed requests of every shape, back to back, with and without credits
task automatic test_malformed();
  req_flit_t f;
  req_op_e bad_ops[12] = '{
      req_op_e'(7'h07),
      req_op_e'(7'h3f),
      req_op_e'(7'h7f),
      req_op_e'(7'h0e),
      req_op_e'(7'h10),
      req_op_e'(7'h1c),
      req_op_e'(7'h1f),
      req_op_e'(7'h40),
      req_op_e'(7'h55),
      req_op_e'(7'h1b),
      req_op_e'(7'h32),
      req_op_e'(7'h0f)
  };
  req_op_e good_ops[5] = '{
      REQ_READ_SHARED,
      REQ_READ_NO_SNP,
      REQ_WRITE_BACK_FULL,
      REQ_EVICT,
      REQ_WRITE_CLEAN_FULL
  };
  start_test("ingress_malformed");
  quiet_requesters();
  wait_cycles(20);

  // Without credits
  for (int round = 0; round < 2; round++) begin
    foreach (bad_ops[i]) begin
      f = make_request(i, 0, 1);
      f.opcode = bad_ops[i];
      f.allow_retry = 1'(round);
      issue(f);
    end
    foreach (good_ops[i]) begin
      f = make_request(i + 12, 1, 2);
      f.opcode = good_ops[i];
      f.size = 3'd5;
      f.allow_retry = 1'(round);
      issue(f);
      f = make_request(i + 12, 1, 2);
      f.opcode = good_ops[i];
      f.addr[5:0] = 6'd32;
      f.allow_retry = 1'(round);
      issue(f);
      f = make_request(i + 12, 1, 2);
      f.opcode = good_ops[i];
      f.addr[9:6] = SLICE ^ 4'h3;
      f.allow_retry = 1'(round);
      issue(f);
      f = make_request(i + 12, 1, 2);
      f.opcode = good_ops[i];
      f.allow_retry = 1'b0;
      issue(f);
      f = make_request(i + 20, 1, 2);
      f.opcode = good_ops[i];
      f.src_id = RN_BASE + node_t'(NUM_RN + i);
      f.allow_retry = 1'(round);
      issue(f);
      f.src_id = RN_BASE - node_t'(i + 1);
      issue(f);
    end
    f = make_request(3, 0, 0);
    f.opcode = REQ_READ_NO_SNP;
    f.size = 3'd7;
    issue(f);
    f = make_request(3, 0, 0);
    f.opcode = REQ_READ_ONCE;
    f.size = 3'd3;
    f.addr[5:0] = 6'd4;
    issue(f);
  end
  drain();

  // With credits, spent on requests with a wrong slice
  retire_mode = RETIRE_GATED;
  retire_gate = 0;
  for (int rn = 0; rn < NUM_RN; rn++) for (int k = 0; k < 3; k++) issue_new(rn, rn % 4, 0);
  wait_answered();
  malformed_spend = 1;
  retire_gate = 1;
  retire_gap = 6;
  drain();
  malformed_spend = 0;
  if (malformed_spent < 8)
    fail($sformatf("only %0d credits spent on malformed requests", malformed_spent));

  // More retries than a requester and class may have waiting
  retire_gate = 0;
  for (int rn = 0; rn < 22; rn++) for (int k = 0; k < 4; k++) issue_new(rn, 0, 1);
  wait_answered();
  for (int k = 0; k < RETRY_DEPTH + 3; k++) issue_new(30, 0, 1);
  wait_answered();
  retire_gate = 1;
  retire_gap  = 2;
  drain();

  require_hit("error_ERR_BAD_OPCODE", 20);
  require_hit("error_ERR_BAD_SIZE", 10);
  require_hit("error_ERR_BAD_SLICE", 10);
  require_hit("error_ERR_BAD_SOURCE", 10);
  require_hit("error_ERR_NO_CREDIT", 5);
  require_hit("malformed_credit_released", 8);
  require_hit("retry_overflow", 3);
  if (!rsp_opcodes.exists(int'(RSP_COMP)) || !rsp_opcodes.exists(int'(RSP_COMP_DBID_RESP)))
    fail("not every response shape was seen");
  end_test("");
endtask

// Everything at once, with output backpressure
task automatic test_random();
  int mins[NUM_PART];
  int maxes[NUM_PART];
  int next_rewrite;
  int next_odd;
  start_test("ingress_random");
  random_quotas(mins, maxes, 5);
  set_quotas(mins, maxes);
  set_weights(urange(0, 15), urange(0, 15), urange(0, 15), urange(0, 15), urange(0, 6));
  for (int rn = 0; rn < NUM_RN; rn++) rn_limit[rn] = urange(2, 8);
  rsp_ready_percent = 70;
  dat_ready_percent = 60;
  return_percent = 10;
  issue_budget = 6000;
  issue_percent = 30;
  latency_min = 1;
  latency_max = 150;
  next_rewrite = cycle + 300;
  next_odd = cycle + 40;
  while (issued < issue_budget) begin
    next_cycle();
    if (cycle >= next_rewrite) begin
      random_quotas(mins, maxes, 5);
      set_quotas(mins, maxes);
      next_rewrite = cycle + urange(100, 600);
    end
    if (cycle >= next_odd) begin
      req_flit_t f = make_request(urange(0, NUM_RN - 1), urange(0, NUM_PART - 1), urange(0, 3));
      case (urange(
          0, 3
      ))
        0: f.opcode = REQ_MAKE_UNIQUE;
        1: f.addr[9:6] = SLICE + 4'd2;
        2: f.allow_retry = 1'b0;
        default: f.size = 3'd2;
      endcase
      issue(f);
      next_odd = cycle + urange(10, 120);
    end
  end
  drain();
  end_test("");
endtask

// Grants per partition and per requester in a partition, from the log
function automatic int grants_to(int rn, int part, int first);
  int n = 0;
  for (int i = first; i < grant_log_rn.size(); i++)
    if ((rn < 0 || grant_log_rn[i] == rn) && grant_log_part[i] == part) n++;
  return n;
endfunction

// A partition that passes its rules for two cycles in every 32, while 31
// requesters of another partition are granted every freed ID in between.
// The window drifts against the rounds of the other partition, so it meets
// the rare requester at many places in a round.
task automatic test_rare_window();
  localparam int RARE = 3;
  localparam int PERIOD = 32;
  int windows;
  int first;
  int rare_grants;
  start_test("ingress_rare_window");
  enforce_wait_limit = 1;
  model.held_back[RARE] = 1;
  for (int rn = 0; rn < NUM_RN; rn++) begin
    rn_class[rn] = 0;
    rn_part[rn]  = (rn == NUM_RN - 1) ? RARE : 2;
    rn_limit[rn] = 8;
  end
  debt[RARE]    = 1'b1;
  issue_budget  = 1000000;
  issue_percent = 60;
  latency_min   = 120;
  latency_max   = 130;
  wait_cycles(600);

  windows = 0;
  first   = grant_log_rn.size();
  for (int w = 0; w < 4 * 31; w++) begin
    wait_cycles(PERIOD - 2);
    debt[RARE] = 1'b0;
    wait_cycles(2);
    debt[RARE] = 1'b1;
    windows++;
  end
  wait_cycles(20);
  rare_grants = grants_to(NUM_RN - 1, RARE, first);
  issue_budget = issued;
  debt[RARE] = 1'b0;
  drain();

  // The rare requester keeps its place while it cannot offer, so it comes
  // first in the order within a few windows. The model checks the order of
  // every grant; this only guards against a requester passed by a pointer.
  if (rare_grants * 8 < windows)
    fail($sformatf("requester %0d granted in %0d of %0d windows of partition %0d", NUM_RN - 1,
                   rare_grants, windows, RARE));
  end_test($sformatf(", partition %0d granted in %0d of %0d windows", RARE, rare_grants, windows));
endtask

// A partition at its maximum frees one ID at a time while the requesters of
// another partition offer throughout
task automatic test_capped_one_at_a_time();
  int mins [NUM_PART];
  int maxes[NUM_PART];
  int count[4];
  int low;
  int high;
  int capped;
  start_test("ingress_capped_one_at_a_time");
  enforce_wait_limit = 1;
  model.held_back[1] = 1;
  model.capped_back[1] = 1;
  for (int p = 0; p < NUM_PART; p++) begin
    mins[p]  = 0;
    maxes[p] = NUM_REQ_ID;
  end
  maxes[1] = 2;
  set_quotas(mins, maxes);
  for (int rn = 0; rn < NUM_RN; rn++) begin
    rn_class[rn] = 0;
    rn_part[rn]  = (rn < 4) ? 1 : 2;
    rn_limit[rn] = 4;
  end
  part_latency[1] = 100;
  part_latency[2] = 150;
  issue_budget    = 6000;
  issue_percent   = 50;
  latency_min     = 20;
  latency_max     = 60;
  while (issued < issue_budget) @(negedge clk);
  capped = 0;
  for (int k = 0; k < 4; k++) begin
    count[k] = grants_to(k, 1, 0);
    capped += count[k];
  end
  drain();
  low  = count[0];
  high = count[0];
  for (int k = 1; k < 4; k++) begin
    if (count[k] < low) low = count[k];
    if (count[k] > high) high = count[k];
  end
  if (capped < 40) fail($sformatf("only %0d grants in partition 1", capped));
  if (high - low > 1)
    fail($sformatf("partition 1 grants by requester %0d %0d %0d %0d, not in turn", count[0],
                   count[1], count[2], count[3]));
  end_test($sformatf(", partition 1 grants by requester %0d %0d %0d %0d", count[0], count[1],
                     count[2], count[3]));
endtask

// The shape of partition_flood: a protected partition below its minimum and
// fifteen equal partitions sharing a pool that stays full
task automatic test_flood_miniature();
  int mins [NUM_PART];
  int maxes[NUM_PART];
  int first;
  int low;
  int high;
  int per_part[NUM_PART];
  start_test("ingress_flood_miniature");
  enforce_wait_limit = 1;
  for (int p = 0; p < NUM_PART; p++) begin
    mins[p]  = 0;
    maxes[p] = NUM_REQ_ID;
    model.held_back[p] = p != 0;
  end
  mins[0] = 16;
  set_quotas(mins, maxes);
  for (int rn = 0; rn < NUM_RN; rn++) begin
    rn_class[rn] = (rn < 2) ? rn : 0;
    rn_part[rn]  = (rn < 2) ? 0 : 1 + (rn - 2) % 15;
    rn_limit[rn] = 8;
  end
  issue_budget  = 1000000;
  issue_percent = 80;
  latency_min   = 100;
  latency_max   = 160;
  wait_cycles(2000);
  first = grant_log_rn.size();
  wait_cycles(20000);
  for (int p = 1; p < NUM_PART; p++) per_part[p] = grants_to(-1, p, first);
  issue_budget = issued;
  drain();
  low  = per_part[1];
  high = per_part[1];
  for (int p = 2; p < NUM_PART; p++) begin
    if (per_part[p] < low) low = per_part[p];
    if (per_part[p] > high) high = per_part[p];
  end
  if (low < 100) fail($sformatf("a flood partition had only %0d grants", low));
  if (high * 100 > low * 115)
    fail($sformatf("flood partitions granted %0d to %0d times, ratio above 1.15", low, high));
  end_test($sformatf(", flood partitions granted %0d to %0d times", low, high));
endtask

// Two classes retry into one partition held at its maximum. Class 0 always
// has offers in another partition, class 1 only in the held one.
task automatic test_two_classes_held();
  int mins [NUM_PART];
  int maxes[NUM_PART];
  int held_grants[NUM_CLASS];
  int waiter;
  start_test("ingress_two_classes_held");
  enforce_wait_limit = 1;
  model.held_back[1] = 1;
  model.capped_back[1] = 1;
  for (int p = 0; p < NUM_PART; p++) begin
    mins[p]  = 0;
    maxes[p] = NUM_REQ_ID;
  end
  maxes[1] = 2;
  set_quotas(mins, maxes);
  for (int rn = 0; rn < NUM_RN; rn++) begin
    rn_class[rn] = (rn == 5) ? 1 : 0;
    rn_part[rn]  = (rn == 0 || rn == 5) ? 1 : 2;
    rn_limit[rn] = 8;
  end
  part_latency[1] = 150;
  part_latency[2] = 150;
  issue_budget    = 8000;
  issue_percent   = 60;
  latency_min     = 20;
  latency_max     = 60;
  while (issued < issue_budget) @(negedge clk);
  for (int c = 0; c < NUM_CLASS; c++) held_grants[c] = 0;
  foreach (grant_log_part[i]) if (grant_log_part[i] == 1) held_grants[grant_log_class[i]]++;
  waiter = grants_to(0, 1, 0);
  drain();
  if (held_grants[0] < 10 || held_grants[1] < 10)
    fail($sformatf("partition 1 grants by class %0d and %0d", held_grants[0], held_grants[1]));
  if (held_grants[0] * 100 < 40 * (held_grants[0] + held_grants[1]) ||
      held_grants[1] * 100 < 40 * (held_grants[0] + held_grants[1]))
    fail($sformatf("partition 1 grants by class %0d and %0d, not shared", held_grants[0],
                   held_grants[1]));
  end_test($sformatf(", partition 1 grants by class %0d and %0d, %0d of them to requester 0",
                     held_grants[0], held_grants[1], waiter));
endtask

// A requester's oldest retry waits in a partition at its maximum that frees
// an ID rarely, while its newer retries of another partition keep winning
// grants, and two requesters wait only in the rare partition
task automatic test_rare_partition_oldest();
  localparam int RARE = 1;
  int mins [NUM_PART];
  int maxes[NUM_PART];
  int rare_grants;
  start_test("ingress_rare_partition_oldest");
  enforce_wait_limit = 1;
  model.held_back[RARE] = 1;
  model.capped_back[RARE] = 1;
  for (int p = 0; p < NUM_PART; p++) begin
    mins[p]  = 0;
    maxes[p] = NUM_REQ_ID;
  end
  maxes[RARE] = 2;
  set_quotas(mins, maxes);
  for (int rn = 0; rn < NUM_RN; rn++) begin
    rn_class[rn] = 0;
    rn_part[rn]  = (rn == 1 || rn == 2) ? RARE : 2;
    rn_limit[rn] = (rn == 1 || rn == 2) ? 4 : 8;
  end
  rn_active[0] = 0;
  part_latency[RARE] = 400;
  part_latency[2] = 150;
  issue_budget = 8000;
  issue_percent = 60;
  latency_min = 20;
  latency_max = 60;
  wait_cycles(300);
  issue_new(0, RARE, 0);
  for (int k = 0; k < 2000 && retried[0][0][RARE].size() == 0; k++) @(negedge clk);
  if (retried[0][0][RARE].size() != 1) fail("requester 0's request of the rare partition was not retried");
  rn_active[0] = 1;
  while (issued < issue_budget) @(negedge clk);
  rare_grants = grants_to(0, RARE, 0);
  drain();
  if (rare_grants == 0) fail("requester 0 was never granted the rare partition while it flooded");
  end_test($sformatf(", %0d grants of partition %0d to requester 0, %0d to requesters 1 and 2",
                     rare_grants, RARE, grants_to(1, RARE, 0) + grants_to(2, RARE, 0)));
endtask

// The first requester in every class order retries only into a partition in
// memory debt, while the other requesters retry into three partitions
task automatic test_debt_first_in_order();
  localparam int DEBTOR = 4;
  int release_mark;
  start_test("ingress_debt_first_in_order");
  enforce_wait_limit = 1;
  model.held_back[DEBTOR] = 1;
  for (int rn = 0; rn < NUM_RN; rn++) begin
    rn_part[rn]  = (rn == 0) ? DEBTOR : 5 + rn % 3;
    rn_limit[rn] = 6;
  end
  debt[DEBTOR]  = 1'b1;
  issue_budget  = 1000000;
  issue_percent = 60;
  latency_min   = 60;
  latency_max   = 200;
  wait_cycles(2000);
  release_mark = grant_log_rn.size();
  wait_cycles(2000);
  if (grant_log_rn.size() - release_mark < 200)
    fail($sformatf("only %0d grants in 2000 cycles while partition %0d is in debt",
                   grant_log_rn.size() - release_mark, DEBTOR));
  for (int c = 0; c < TOP_CLASS; c++)
    if (class_grants[c] < 20) fail($sformatf("only %0d grants of class %0d while partition %0d is in debt",
                                             class_grants[c], c, DEBTOR));
  if (grants_to(0, DEBTOR, 0) != 0) fail("grant to a partition in debt");
  if (model.waiting(0, DEBTOR) + model.waiting(1, DEBTOR) + model.waiting(2, DEBTOR) +
      model.waiting(3, DEBTOR) == 0)
    fail("no retries wait in the partition in debt");
  release_mark = grant_log_rn.size();
  debt[DEBTOR] = 1'b0;
  wait_cycles(2000);
  issue_budget = issued;
  drain();
  if (grants_to(0, DEBTOR, release_mark) == 0) fail("partition in debt not granted after the debt ended");
  end_test($sformatf(", grants by class %0d %0d %0d %0d", class_grants[0], class_grants[1],
                     class_grants[2], class_grants[3]));
endtask

// A requester of class 1 sends a new request to a capped partition right as
// each of its IDs retires, while a retry of class 0 waits there
task automatic test_new_request_after_retire();
  localparam int CAPPED = 6;
  localparam int WAITER = 3;
  localparam int ARRIVER = 9;
  int mins [NUM_PART];
  int maxes[NUM_PART];
  start_test("ingress_new_request_after_retire");
  enforce_wait_limit = 1;
  model.held_back[CAPPED] = 1;
  model.capped_back[CAPPED] = 1;
  quiet_requesters();
  for (int p = 0; p < NUM_PART; p++) begin
    mins[p]  = 0;
    maxes[p] = NUM_REQ_ID;
  end
  maxes[CAPPED] = 2;
  set_quotas(mins, maxes);
  retire_mode = RETIRE_GATED;
  retire_gate = 0;
  wait_cycles(20);
  issue_new(ARRIVER, CAPPED, 1);
  issue_new(ARRIVER, CAPPED, 1);
  wait_answered();
  issue_new(WAITER, CAPPED, 0);
  wait_answered();
  if (retried[WAITER][0][CAPPED].size() != 1) fail("the class 0 request was not retried");

  // Each retire frees an ID that the next request of class 1 reaches first
  for (int k = 0; k < 6 && retried[WAITER][0][CAPPED].size() != 0; k++) begin
    next_cycle();
    retire_part_request = CAPPED;
    issue_new(ARRIVER, CAPPED, 1);
    wait_answered();
    wait_cycles(10);
  end
  if (grants_to(WAITER, CAPPED, 0) == 0)
    fail("the class 0 retry was not granted while class 1 kept sending new requests");
  require_hit("retry_reserved", 1);
  retire_gate = 1;
  retire_gap  = 2;
  drain();
  end_test($sformatf(", %0d grants of partition %0d to class 0", grants_to(WAITER, CAPPED, 0), CAPPED));
endtask

// A lone requester with many credits of one key, so that a credited request
// often meets the grant of the cycle before on the same key, which took a
// lower ID than its older credits
task automatic test_credit_same_key();
  localparam int RN = 5;
  localparam int PART = 7;
  int mins [NUM_PART];
  int maxes[NUM_PART];
  start_test("ingress_credit_same_key");
  quiet_requesters();
  for (int p = 0; p < NUM_PART; p++) begin
    mins[p]  = 0;
    maxes[p] = NUM_REQ_ID;
  end
  maxes[PART] = 4;
  set_quotas(mins, maxes);
  rn_active[RN] = 1;
  rn_part[RN] = PART;
  rn_class[RN] = 2;
  rn_limit[RN] = 8;
  latency_min = 4;
  latency_max = 16;
  issue_budget = 1500;
  issue_percent = 100;
  same_key_spends = 0;
  same_key_watch = 1;
  while (issued < issue_budget) @(negedge clk);
  drain();
  same_key_watch = 0;
  require_hit("accept_credited", 500);
  if (same_key_spends < 20)
    fail($sformatf("only %0d credits spent in the cycle after a grant of the same key",
                   same_key_spends));
  end_test($sformatf(", %0d credits spent in the cycle after a grant of the same key",
                     same_key_spends));
endtask

// The shared pool holds two entries, both in use. A retire frees one while
// a retry waits for it, and a new request of another partition reaches the
// head before, in or after the cycle of the grant. When both meet in one
// cycle the arrival must take the entry.
task automatic test_pool_race();
  localparam int WAITER = 1;
  localparam int ARRIVER = 2;
  localparam int FILLER = 0;
  int mins [NUM_PART];
  int maxes[NUM_PART];
  int arrival_won;
  int grant_won;
  int same_cycle;
  start_test("ingress_pool_race");
  quiet_requesters();
  for (int p = 0; p < NUM_PART; p++) begin
    mins[p]  = 0;
    maxes[p] = NUM_REQ_ID;
  end
  mins[0] = MIN_QUOTA_SUM_MAX - 2;
  set_quotas(mins, maxes);
  arrival_won = 0;
  grant_won = 0;
  same_cycle = 0;
  for (int offset = 0; offset <= 3; offset++) begin
    int first_grant;
    retire_mode = RETIRE_GATED;
    retire_gate = 0;
    wait_cycles(10);
    issue_new(FILLER, 1, 0);
    issue_new(FILLER, 1, 0);
    wait_answered();
    issue_new(WAITER, 1, 0);
    wait_answered();
    if (retried[WAITER][0][1].size() != 1) fail("the waiting request was not retried");
    first_grant = grant_log_rn.size();
    accept_cycle[ARRIVER] = -1;
    next_cycle();
    retire_part_request = 1;
    wait_cycles(offset);
    issue_new(ARRIVER, 2, 0);
    wait_answered();
    wait_cycles(10);
    if (grants_to(WAITER, 1, first_grant) != 0) begin
      grant_won++;
    end else begin
      arrival_won++;
      if (accept_cycle[ARRIVER] == retire_cycles[$] + 2) same_cycle++;
    end
    retire_gate = 1;
    retire_gap  = 2;
    drain();
  end
  if (arrival_won == 0 || grant_won == 0)
    fail($sformatf("the arrival won %0d times and the grant %0d times", arrival_won, grant_won));
  if (same_cycle == 0) fail("no arrival took the entry in the cycle of the grant");
  end_test($sformatf(", arrival first %0d times (%0d in the grant's cycle), grant first %0d times",
                     arrival_won, same_cycle, grant_won));
endtask

// A maximum lowered while requests of its partition arrive back to back,
// so that arrivals meet the write's cycle and the one after it, then raised
// again with retries waiting
task automatic test_max_lowered();
  localparam int PART = 3;
  int mins [NUM_PART];
  int maxes[NUM_PART];
  int accepted;
  start_test("ingress_max_lowered");
  quiet_requesters();
  for (int p = 0; p < NUM_PART; p++) begin
    mins[p]  = 0;
    maxes[p] = NUM_REQ_ID;
  end
  maxes[PART] = 10;
  set_quotas(mins, maxes);
  retire_mode = RETIRE_GATED;
  retire_gate = 0;
  wait_cycles(20);
  for (int k = 0; k < 7; k++) issue_new(0, PART, 0);
  wait_answered();
  for (int k = 1; k <= 6; k++) issue_new(k, PART, 1);
  wait_cycles(3);
  next_cycle();
  maxes[PART] = 7;
  set_quotas(mins, maxes);
  wait_answered();
  accepted = model.used[PART] - 7;
  if (accepted == 0 || accepted == 6)
    fail($sformatf("%0d of 6 requests accepted across the quota write", accepted));
  wait_cycles(10);
  next_cycle();
  maxes[PART] = 12;
  set_quotas(mins, maxes);
  wait_cycles(20);
  retire_gate = 1;
  retire_gap  = 3;
  drain();
  require_hit("retry_at_max", 1);
  end_test($sformatf(", %0d of 6 accepted across the quota write", accepted));
endtask

// Each case runs in a fork of its own so that Verilator makes it a coroutine of its
// own. Inlined into one process, the cases became one C++ function that took gcc
// minutes at -O1. The branch starts at once and its end resumes this task in the
// same step, so the order of events is the same as a plain call.
task automatic run_case(string name);
  enforce_wait_limit = 0;
  case (name)
    "ingress_link_credits": fork test_link_credits(); join
    "ingress_link_tx": fork test_link_tx(); join
    "ingress_quota": fork test_quota(); join
    "ingress_quota_rewrite": fork test_quota_rewrite(); join
    "ingress_credit_order": fork test_credit_order(); join
    "ingress_class_aging": fork test_class_aging(); join
    "ingress_class_age_one": fork test_class_age_one(); join
    "ingress_class_age_two": fork test_class_age_two(); join
    "ingress_capped_partition": fork test_capped_partition(); join
    "ingress_capped_rotation": fork test_capped_rotation(); join
    "ingress_lone_requester": fork test_lone_requester(); join
    "ingress_reset_first_grant": fork test_reset_first_grant(); join
    "ingress_mixed_partition_retry": fork test_mixed_partition_retry(); join
    "ingress_starvation_partitions": fork test_starvation_partitions(); join
    "ingress_rare_window": fork test_rare_window(); join
    "ingress_capped_one_at_a_time": fork test_capped_one_at_a_time(); join
    "ingress_flood_miniature": fork test_flood_miniature(); join
    "ingress_two_classes_held": fork test_two_classes_held(); join
    "ingress_rare_partition_oldest": fork test_rare_partition_oldest(); join
    "ingress_debt_first_in_order": fork test_debt_first_in_order(); join
    "ingress_new_request_after_retire": fork test_new_request_after_retire(); join
    "ingress_credit_same_key": fork test_credit_same_key(); join
    "ingress_pool_race": fork test_pool_race(); join
    "ingress_max_lowered": fork test_max_lowered(); join
    "ingress_pcrd_return": fork test_pcrd_return(); join
    "ingress_malformed": fork test_malformed(); join
    "ingress_random": fork test_random(); join
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask

// Class aging with an age limit no larger than the number of other waiting classes

  // Requesters 20 to 31 hold 84 IDs of one partition with reads whose CompAcks we keep back, so
  // every request of the senders is retried. Each CompAck we then send frees one ID, and every
  // waiting class offers when it is freed, so each grant goes by the class pick alone.
  localparam int AGING_HOLDER_FIRST = 20;
  localparam int AGING_HELD_EACH = 7;
  localparam int AGING_HELD = (NUM_RN - AGING_HOLDER_FIRST) * AGING_HELD_EACH;
  localparam int AGING_SENDERS = 20;
  localparam int AGING_SENT_EACH = 4;
  localparam int AGING_HELD_PART = 2;
  localparam int AGING_ACK_GAP = 40;

  // Limit 1: classes 0 to 2 in partitions 0 and 1, which the 84 IDs shut behind the full shared
  // pool. Limit 2: all four classes in the held partition itself, whose minimum quota of 84
  // leaves no shared pool and lets a freed ID pass rules 2 to 5 for every class, so its turn
  // never decides. The partitions are not marked as held for the retry checker. They are shut
  // only while no ID is free, when nothing can be granted, and every class offers again before
  // a freed ID is granted, so the bounds of freely running partitions hold.
  task t_class_age_limit(int limit);
    logic [15:0] weight = limit == 1 ? 16'hf12d : 16'h4222;
    int classes = limit == 1 ? 3 : NUM_CLASS;
    int expected[NUM_CLASS];
    int left[NUM_CLASS];
    int since[NUM_CLASS];
    int worst[NUM_CLASS];
    int first_late_class = -1;
    int first_late_grant = 0;
    int grants = 0;
    int bound = limit + 3 + 2;
    int holder = AGING_HOLDER_FIRST;
    string order = "";
    longint start;
    longint k = 1 << 20;

    if (limit != 1) apb_write(REG_QUOTA_MIN + 4 * AGING_HELD_PART, AGING_HELD);
    apb_write(REG_CLASS_WEIGHT, 32'(weight));
    apb_write(REG_CLASS_AGE_LIMIT, limit);

    // The held IDs
    for (int r = AGING_HOLDER_FIRST; r < NUM_RN; r++) begin
      env.rn[r].hold_acks = 1;
      for (int i = 0; i < AGING_HELD_EACH; i++) env.rn[r].cmd_req(REQ_READ_SHARED, k++, 0, AGING_HELD_PART);
    end
    for (int r = AGING_HOLDER_FIRST; r < NUM_RN; r++) wait_acks_held(r, AGING_HELD_EACH);
    `TB_CHECK("reads of the held IDs retried", 0, env.sb.retries[0])

    // Every request of the senders is retried
    foreach (expected[c]) expected[c] = 0;
    for (int r = 0; r < AGING_SENDERS; r++)
      for (int i = 0; i < AGING_SENT_EACH; i++) begin
        int cls = r % classes;
        env.rn[r].cmd_req(REQ_READ_SHARED, k++, cls, limit == 1 ? r % 2 : AGING_HELD_PART);
        expected[cls]++;
      end
    start = tb_ctx::cycle;
    while (waiting_retries(0) + waiting_retries(1) + waiting_retries(2) + waiting_retries(3) <
           AGING_SENDERS * AGING_SENT_EACH) begin
      @(negedge vif.clk);
      if (tb_ctx::cycle - start > 4000) break;
    end
    cycles(20);
    for (int c = 0; c < NUM_CLASS; c++) begin
      `TB_CHECK($sformatf("retries of class %0d waiting before the first CompAck", c), expected[c], waiting_retries(c))
      `TB_CHECK($sformatf("PCrdGrants of class %0d before the first CompAck", c), 0, env.sb.grants[c])
      left[c] = expected[c];
    end

    // One held CompAck every AGING_ACK_GAP cycles until every retry is credited
    tb_retry_check::log.delete();
    tb_retry_check::log_on = 1;
    start = tb_ctx::cycle;
    while (waiting_retries(0) + waiting_retries(1) + waiting_retries(2) + waiting_retries(3) != 0) begin
      if (env.rn[holder].acks_held.size() != 0) env.mesh.send_rsp(env.rn[holder].acks_held.pop_front());
      holder = holder + 1 == NUM_RN ? AGING_HOLDER_FIRST : holder + 1;
      cycles(AGING_ACK_GAP);
      if (tb_ctx::cycle - start > 2 * AGING_HELD * AGING_ACK_GAP)
        tb_ctx::fail("time-out: retries still waiting long after the held CompAcks");
    end
    tb_retry_check::log_on = 0;
    for (int r = AGING_HOLDER_FIRST; r < NUM_RN; r++) begin
      env.rn[r].hold_acks = 0;
      while (env.rn[r].acks_held.size() != 0) env.mesh.send_rsp(env.rn[r].acks_held.pop_front());
    end
    wait_idle();

    // Grants of other classes between two grants of a class, counted while it has retries left
    foreach (since[c]) begin
      since[c] = 0;
      worst[c] = 0;
    end
    foreach (tb_retry_check::log[i]) begin
      tb_retry_check::event_t e = tb_retry_check::log[i];
      if (!e.grant) continue;
      grants++;
      order = {order, $sformatf(" %0d", e.cls)};
      for (int c = 0; c < NUM_CLASS; c++)
        if (c == e.cls) since[c] = 0;
        else if (left[c] != 0) begin
          since[c]++;
          if (since[c] > worst[c]) worst[c] = since[c];
          if (since[c] > bound && first_late_class < 0) begin
            first_late_class = c;
            first_late_grant = grants;
          end
        end
      left[e.cls]--;
    end
    $display("class_age_limit_%0d %s: classes of the %0d PCrdGrants in TXRSP order:%s", limit, tb_ctx::variant, grants,
             order);
    for (int c = 0; c < classes; c++)
      $display("FIGURE class_age_limit_%0d %s class %0d: %0d PCrdGrants of other classes at worst between two of the class (target %0d)",
               limit, tb_ctx::variant, c, worst[c], bound);
    `TB_CHECK("PCrdGrants after the held CompAcks", AGING_SENDERS * AGING_SENT_EACH, grants)
    if (first_late_class >= 0)
      tb_ctx::fail($sformatf("class pick with CLASS_AGE_LIMIT %0d CLASS_WEIGHT 0x%04h: PCrdGrants of other classes in a row while class %0d had retries waiting, expected at most %0d seen %0d (first past the bound at grant %0d of %0d)",
                             limit, weight, first_late_class, bound, worst[first_late_class], first_late_grant,
                             grants));
    tb_ctx::checks++;
  endtask

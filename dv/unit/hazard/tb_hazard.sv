// Hazard CAM unit testbench
module tb_hazard;
  import ahn_pkg::*;

  localparam int unsigned IDS = NUM_REQ_ID;
  localparam int unsigned LOOKUP_WAIT_LIMIT = IDS + 4;
  localparam int unsigned POOL_LINES = 8;
  localparam int unsigned RANDOM_CYCLES = 60000;
  localparam longint WATCHDOG_CYCLES = 400000;
  localparam int unsigned DRAIN_CYCLES = 4000;

  typedef struct {
    int     id;
    longint due;
  } response_t;

  logic           clk;
  logic           rst_n;
  logic           alloc_valid;
  alloc_t         alloc;
  logic           lookup_valid;
  sf_req_t        lookup;
  logic           lookup_ready;
  logic           sf_rsp_valid;
  sf_rsp_t        sf_rsp;
  logic           retire_valid;
  retire_t        retire;
  logic           search_valid;
  hazard_search_t search;
  logic           found_valid;
  hazard_found_t  found;
  logic [IDS-1:0][NUM_PART-1:0] waiter_part;
  logic [IDS-1:0][NUM_PART-1:0] waiter_top;

  ahn_hazard dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_alloc_valid (alloc_valid),
      .i_alloc       (alloc),
      .o_lookup_valid(lookup_valid),
      .o_lookup      (lookup),
      .i_lookup_ready(lookup_ready),
      .i_sf_rsp_valid(sf_rsp_valid),
      .i_sf_rsp      (sf_rsp),
      .i_retire_valid(retire_valid),
      .i_retire      (retire),
      .i_search_valid(search_valid),
      .i_search      (search),
      .o_found_valid (found_valid),
      .o_found       (found),
      .o_waiter_part (waiter_part),
      .o_waiter_top  (waiter_top)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Watchdog
  longint watchdog_count = 0;
  always @(posedge clk) begin
    watchdog_count++;
    if (watchdog_count > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_hazard: watchdog after %0d cycles", watchdog_count);
    end
  end

  // Model state
  // The model keeps every live ID with its line and arrival number. The head of
  // a line is its live ID with the lowest arrival number, and only a head may
  // send a lookup, so chain order is checked on every lookup the CAM sends.
  bit live[IDS];
  alloc_t alloc_of[IDS];
  longint arrival_of[IDS];
  bit sent[IDS];
  bit answered[IDS];
  int unsigned lookup_wait[IDS];
  logic [NUM_PART-1:0] mark_part[IDS];
  logic [NUM_PART-1:0] mark_top[IDS];
  longint arrival_count;
  response_t responses[$];

  // Stimulus for the coming cycle
  bit next_alloc;
  alloc_t next_alloc_req;
  bit next_retire;
  int next_retire_id;
  bit next_response;
  int next_response_id;
  bit next_search;
  hazard_search_t next_search_req;
  bit next_ready;

  // Expected search answer, checked one cycle later
  bit expect_found_valid;
  bit expect_found_hit;
  int expect_found_id;
  binv_t expect_found_slot;

  // Bookkeeping
  longint cycle;
  int unsigned checks;
  int unsigned total_lookups;
  string case_name;
  int lookup_log[$];
  bit seen_lookup;
  int seen_lookup_id;
  bit seen_found;
  bit seen_found_hit;
  int seen_found_id;
  int unsigned response_delay_max;
  line_t pool[POOL_LINES];

  req_op_e opcodes[] = '{
      REQ_READ_SHARED,
      REQ_READ_CLEAN,
      REQ_READ_ONCE,
      REQ_READ_NO_SNP,
      REQ_READ_UNIQUE,
      REQ_READ_NOT_SHARED_DIRTY,
      REQ_EVICT,
      REQ_WRITE_BACK_FULL,
      REQ_WRITE_BACK_PTL,
      REQ_WRITE_CLEAN_FULL,
      REQ_ATOMIC_COMPARE,
      REQ_STASH_ONCE_SHARED
  };

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      $fatal(1, "tb_hazard: case %s, cycle %0d: %s", case_name, cycle, what);
    end
    checks++;
  endtask

  task automatic require(input bit ok, input string what);
    if (!ok) begin
      $fatal(1, "tb_hazard: case %s, cycle %0d: stimulus error: %s", case_name, cycle, what);
    end
  endtask

  function automatic line_t random_line();
    return line_t'({$urandom(), $urandom()});
  endfunction

  // Model queries
  function automatic int head_of(input line_t line);
    int head = -1;
    for (int id = 0; id < IDS; id++) begin
      if (live[id] && pa_line(alloc_of[id].addr) == line) begin
        if (head < 0 || arrival_of[id] < arrival_of[head]) begin
          head = id;
        end
      end
    end
    return head;
  endfunction

  // Heads of the current model state, refreshed whenever the model changes
  bit head_cache[IDS];

  function automatic void refresh_heads();
    for (int id = 0; id < IDS; id++) begin
      head_cache[id] = live[id];
      for (int other = 0; other < IDS && head_cache[id]; other++) begin
        if (live[other] && arrival_of[other] < arrival_of[id] && pa_line(
                alloc_of[other].addr
            ) == pa_line(
                alloc_of[id].addr
            )) begin
          head_cache[id] = 1'b0;
        end
      end
    end
  endfunction

  function automatic bit is_head(input int id);
    return head_cache[id];
  endfunction

  function automatic int live_count();
    int count = 0;
    for (int id = 0; id < IDS; id++) begin
      count += int'(live[id]);
    end
    return count;
  endfunction

  function automatic alloc_t make_alloc(input int id, input line_t line);
    alloc_t request;
    request = '0;
    request.id = id_t'(id);
    request.rn = rn_t'($urandom());
    request.src_id = node_t'($urandom());
    request.txn_id = txn_t'($urandom());
    request.opcode = opcodes[$urandom_range(opcodes.size()-1)];
    request.size = size_t'($urandom());
    request.addr = {line, 6'($urandom())};
    request.qos = qos_t'($urandom());
    request.part_id = part_t'($urandom());
    request.below_min = 1'($urandom());
    request.exp_comp_ack = 1'($urandom());
    return request;
  endfunction

  function automatic void clear_stimulus();
    next_alloc = 1'b0;
    next_retire = 1'b0;
    next_response = 1'b0;
    next_search = 1'b0;
  endfunction

  function automatic void clear_model();
    for (int id = 0; id < IDS; id++) begin
      live[id] = 1'b0;
      sent[id] = 1'b0;
      answered[id] = 1'b0;
      lookup_wait[id] = 0;
      mark_part[id] = '0;
      mark_top[id] = '0;
    end
    responses.delete();
    expect_found_valid = 1'b0;
    refresh_heads();
  endfunction

  // One clock cycle: check this cycle's outputs, update the model with this
  // cycle's inputs, drive them and advance. The DUT outputs are registered, so
  // they do not depend on the inputs of the same cycle.
  task automatic step();
    seen_lookup = 1'b0;
    seen_found  = 1'b0;

    // Search answer from the previous cycle
    check(found_valid == expect_found_valid, $sformatf(
          "found valid expected %0b seen %0b", expect_found_valid, found_valid));
    if (expect_found_valid) begin
      check(found.slot == expect_found_slot, $sformatf(
            "found slot expected %0d seen %0d", expect_found_slot, found.slot));
      check(found.hit == expect_found_hit, $sformatf(
            "found hit expected %0b seen %0b", expect_found_hit, found.hit));
      if (expect_found_hit) begin
        check(int'(found.id) == expect_found_id, $sformatf(
              "found ID expected %0d seen %0d", expect_found_id, found.id));
      end
      seen_found = 1'b1;
      seen_found_hit = found.hit;
      seen_found_id = int'(found.id);
    end

    // Waiter marks of the previous cycles
    for (int id = 0; id < IDS; id++) begin
      check(waiter_part[id] == mark_part[id], $sformatf(
            "waiter partitions of ID %0d expected %h seen %h", id, mark_part[id], waiter_part[id]));
      check(waiter_top[id] == mark_top[id], $sformatf(
            "class 3 waiter partitions of ID %0d expected %h seen %h", id, mark_top[id], waiter_top[id]));
    end

    // Lookup handshake
    if (lookup_valid && next_ready) begin
      int id = int'(lookup.id);
      check(id < IDS, $sformatf("lookup ID %0d out of range", id));
      check(live[id], $sformatf("lookup for ID %0d that is not live", id));
      check(is_head(id), $sformatf(
            "lookup for ID %0d, head of its line is %0d", id, head_of(pa_line(alloc_of[id].addr))));
      check(!sent[id], $sformatf("second lookup for ID %0d", id));
      check(lookup.op == SF_OP_LOOKUP, "lookup op");
      check(lookup.line == pa_line(alloc_of[id].addr), $sformatf(
            "lookup line of ID %0d expected %h seen %h", id, pa_line(alloc_of[id].addr), lookup.line
            ));
      check(lookup.opcode == alloc_of[id].opcode, $sformatf("lookup opcode of ID %0d", id));
      check(lookup.rn == alloc_of[id].rn, $sformatf("lookup rn of ID %0d", id));
      check(lookup.part_id == alloc_of[id].part_id, $sformatf("lookup partition of ID %0d", id));
      check(lookup.below_min == alloc_of[id].below_min, $sformatf("lookup below_min of ID %0d", id
            ));
      check(lookup.upd_state == SF_I && lookup.upd_owner == '0 && lookup.upd_presence == '0,
            "lookup update fields not zero");
      sent[id] = 1'b1;
      lookup_log.push_back(id);
      total_lookups++;
      seen_lookup = 1'b1;
      seen_lookup_id = id;
      if (response_delay_max > 0) begin
        responses.push_back('{id: id, due: cycle + longint'($urandom_range(response_delay_max, 1))
                            });
      end
    end

    // Every head that still owes a lookup is served within the round-robin bound
    for (int id = 0; id < IDS; id++) begin
      if (is_head(id) && !sent[id] && next_ready) begin
        lookup_wait[id]++;
        check(lookup_wait[id] <= LOOKUP_WAIT_LIMIT, $sformatf(
              "head %0d waited %0d ready cycles for its lookup", id, lookup_wait[id]));
      end
    end

    // Expected answer to this cycle's search
    expect_found_valid = next_search;
    if (next_search) begin
      int head = head_of(next_search_req.line);
      expect_found_slot = next_search_req.slot;
      expect_found_hit = head >= 0 && (answered[head] || (next_response && next_response_id == head))
          && !(next_retire && next_retire_id == head);
      expect_found_id = head;
    end

    // Model updates
    if (next_response) begin
      require(sent[next_response_id] && !answered[next_response_id], "response without lookup");
      answered[next_response_id] = 1'b1;
    end
    if (next_retire) begin
      require(is_head(next_retire_id) && answered[next_retire_id], "retire of a non-head");
      live[next_retire_id] = 1'b0;
      mark_part[next_retire_id] = '0;
      mark_top[next_retire_id] = '0;
    end

    // Every earlier live request of another partition on the line is marked,
    // and a request retiring in this cycle is already gone from the model.
    if (next_alloc) begin
      int id = int'(next_alloc_req.id);
      require(!live[id], "alloc of a live ID");
      for (int other = 0; other < IDS; other++) begin
        if (live[other] && pa_line(alloc_of[other].addr) == pa_line(next_alloc_req.addr) &&
            alloc_of[other].part_id != next_alloc_req.part_id) begin
          mark_part[other][next_alloc_req.part_id] = 1'b1;
          if (qos_class(next_alloc_req.qos) == class_t'(TOP_CLASS)) begin
            mark_top[other][next_alloc_req.part_id] = 1'b1;
          end
        end
      end
      mark_part[id] = '0;
      mark_top[id] = '0;
      live[id] = 1'b1;
      alloc_of[id] = next_alloc_req;
      arrival_of[id] = arrival_count++;
      sent[id] = 1'b0;
      answered[id] = 1'b0;
      lookup_wait[id] = 0;
    end
    refresh_heads();

    // Drive
    alloc_valid = next_alloc;
    alloc = next_alloc ? next_alloc_req : alloc_t'($urandom());
    lookup_ready = next_ready;
    retire_valid = next_retire;
    retire = '0;
    retire.id = next_retire ? id_t'(next_retire_id) : id_t'($urandom());
    retire.part_id = part_t'($urandom());
    sf_rsp_valid = next_response;
    sf_rsp = '0;
    sf_rsp.op = SF_OP_LOOKUP;
    sf_rsp.id = next_response ? id_t'(next_response_id) : id_t'($urandom());
    sf_rsp.hit = 1'($urandom());
    search_valid = next_search;
    search.slot = next_search ? next_search_req.slot : binv_t'($urandom());
    search.line = next_search ? next_search_req.line : random_line();

    @(negedge clk);
    cycle++;
  endtask

  // Stimulus helpers
  function automatic int random_free_id();
    int free_ids[$];
    for (int id = 0; id < IDS; id++) begin
      if (!live[id]) begin
        free_ids.push_back(id);
      end
    end
    if (free_ids.size() == 0) begin
      return -1;
    end
    return free_ids[$urandom_range(free_ids.size()-1)];
  endfunction

  function automatic int random_retire_candidate();
    int candidates[$];
    for (int id = 0; id < IDS; id++) begin
      if (is_head(id) && answered[id]) begin
        candidates.push_back(id);
      end
    end
    if (candidates.size() == 0) begin
      return -1;
    end
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  // Deliver at most one due response per cycle
  function automatic void pick_response();
    for (int index = 0; index < responses.size(); index++) begin
      if (responses[index].due <= cycle) begin
        next_response = 1'b1;
        next_response_id = responses[index].id;
        responses.delete(index);
        return;
      end
    end
  endfunction

  task automatic alloc_on(input int id, input line_t line);
    next_alloc = 1'b1;
    next_alloc_req = make_alloc(id, line);
  endtask

  task automatic alloc_in(input int id, input line_t line, input int part, input int req_class);
    next_alloc = 1'b1;
    next_alloc_req = make_alloc(id, line);
    next_alloc_req.part_id = part_t'(part);
    next_alloc_req.qos = {class_t'(req_class), 2'($urandom())};
  endtask

  task automatic search_on(input line_t line);
    next_search = 1'b1;
    next_search_req.slot = binv_t'($urandom());
    next_search_req.line = line;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) begin
      clear_stimulus();
      pick_response();
      step();
    end
  endtask

  // Run until the model holds nothing, retiring answered heads as they appear
  task automatic drain();
    int cycles = 0;
    next_ready = 1'b1;
    while (live_count() > 0) begin
      int id;
      clear_stimulus();
      pick_response();
      id = random_retire_candidate();
      if (id >= 0 && ($urandom_range(2) != 0)) begin
        next_retire = 1'b1;
        next_retire_id = id;
      end
      step();
      cycles++;
      check(cycles < DRAIN_CYCLES, $sformatf("drain stuck with %0d live IDs", live_count()));
    end
    idle(4);
    check(!lookup_valid, "lookup valid after drain");
  endtask

  task automatic reset_for(input int cycles);
    rst_n = 1'b0;
    alloc_valid = 1'b0;
    retire_valid = 1'b0;
    sf_rsp_valid = 1'b0;
    search_valid = 1'b0;
    lookup_ready = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      cycle++;
      check(!lookup_valid && !found_valid, "outputs valid during reset");
    end
    clear_model();
    clear_stimulus();
    rst_n = 1'b1;
  endtask

  // Directed cases
  task automatic case_latency();
    line_t line = random_line();
    case_name = "latency";
    response_delay_max = 0;
    next_ready = 1'b1;
    clear_stimulus();
    alloc_on(5, line);
    step();
    check(lookup_valid && lookup.id == 7'd5, $sformatf(
          "lookup one cycle after alloc: valid %0b ID %0d", lookup_valid, lookup.id));
    clear_stimulus();
    alloc_on(6, line);
    step();
    check(seen_lookup && seen_lookup_id == 5, "lookup of ID 5 taken");
    clear_stimulus();
    next_response = 1'b1;
    next_response_id = 5;
    step();
    clear_stimulus();
    next_retire = 1'b1;
    next_retire_id = 5;
    step();
    check(!lookup_valid, "wake lookup one cycle after retire");
    clear_stimulus();
    step();
    check(lookup_valid && lookup.id == 7'd6, $sformatf(
          "wake lookup two cycles after retire: valid %0b ID %0d", lookup_valid, lookup.id));
    response_delay_max = 3;
    idle(1);
    drain();
  endtask

  task automatic case_chain();
    line_t line = random_line();
    int order[] = '{3, 7, 1, 9, 20, 87, 0};
    case_name = "chain";
    response_delay_max = 4;
    next_ready = 1'b1;
    lookup_log.delete();
    foreach (order[index]) begin
      clear_stimulus();
      pick_response();
      alloc_on(order[index], line);
      step();
    end
    drain();
    check(lookup_log.size() == order.size(), "chain lookup count");
    foreach (order[index]) begin
      check(lookup_log[index] == order[index], $sformatf(
            "chain lookup %0d expected ID %0d seen %0d", index, order[index], lookup_log[index]));
    end
  endtask

  task automatic case_interleaved();
    line_t line_a = random_line();
    line_t line_b = line_a ^ line_t'(1);
    line_t line_c = line_a ^ (line_t'(1) << (LINE_W - 1));
    line_t lines[] = '{line_a, line_b, line_a, line_b, line_c, line_a, line_c, line_a, line_b};
    case_name = "interleaved";
    response_delay_max = 6;
    next_ready = 1'b1;
    lookup_log.delete();
    foreach (lines[index]) begin
      clear_stimulus();
      pick_response();
      alloc_on(40 + index, lines[index]);
      step();
    end
    drain();
    check(lookup_log.size() == lines.size(), "interleaved lookup count");
  endtask

  // The single entry of a line retires around the cycle a new request links to it
  task automatic case_tail_retire();
    case_name = "tail_retire";
    response_delay_max = 1;
    next_ready = 1'b1;
    for (int offset = -1; offset <= 3; offset++) begin
      line_t line = random_line();
      clear_stimulus();
      alloc_on(30, line);
      step();
      idle(6);
      check(answered[30], "tail_retire: ID 30 answered");
      for (int slot = -1; slot <= 3; slot++) begin
        clear_stimulus();
        pick_response();
        if (slot == 0) begin
          alloc_on(31, line);
        end
        if (slot == offset) begin
          next_retire = 1'b1;
          next_retire_id = 30;
        end
        step();
      end
      drain();
    end
  endtask

  task automatic case_search();
    line_t line = random_line();
    line_t other = line ^ (line_t'(1) << 20);
    case_name = "search";
    response_delay_max = 0;

    // Head whose lookup is held by backpressure
    next_ready = 1'b0;
    clear_stimulus();
    alloc_on(12, line);
    step();
    idle(3);
    clear_stimulus();
    search_on(line);
    step();
    clear_stimulus();
    step();
    check(seen_found && !seen_found_hit, "search before lookup sent must miss");

    // Lookup sent, no response yet
    next_ready = 1'b1;
    idle(2);
    check(sent[12], "search: lookup of ID 12 sent");
    clear_stimulus();
    search_on(line);
    step();
    clear_stimulus();
    step();
    check(seen_found && !seen_found_hit, "search before lookup response must miss");

    // Response in the search cycle
    clear_stimulus();
    search_on(line);
    next_response = 1'b1;
    next_response_id = 12;
    step();
    clear_stimulus();
    search_on(other);
    step();
    check(seen_found && seen_found_hit && seen_found_id == 12,
          "search in the response cycle must hit");
    clear_stimulus();
    search_on(line);
    alloc_on(13, line);
    step();
    check(seen_found && !seen_found_hit, "search of another line must miss");
    clear_stimulus();
    search_on(line);
    step();
    check(seen_found && seen_found_hit, "search after the response must hit");

    // Head retiring in the search cycle, then a successor not yet looked up
    clear_stimulus();
    search_on(line);
    next_retire = 1'b1;
    next_retire_id = 12;
    step();
    check(seen_found && seen_found_hit, "search with waiter behind must hit the head");
    clear_stimulus();
    search_on(line);
    step();
    check(seen_found && !seen_found_hit, "search in the retire cycle must miss");
    response_delay_max = 2;
    clear_stimulus();
    step();
    check(seen_found && !seen_found_hit, "search of a woken head before its lookup must miss");
    drain();
  endtask

  // Marks set by later requests of other partitions on the line, and only by
  // them: the same partition and another line leave an entry unmarked.
  task automatic case_marks();
    line_t line = random_line();
    line_t other = line ^ line_t'(1);
    case_name = "marks";
    response_delay_max = 2;
    next_ready = 1'b1;
    clear_stimulus();
    alloc_in(10, line, 4, 0);
    step();
    clear_stimulus();
    alloc_in(11, line, 4, 3);
    step();
    clear_stimulus();
    alloc_in(12, other, 7, 3);
    step();
    check(waiter_part[10] == '0 && waiter_top[10] == '0, "same partition and other line do not mark");
    clear_stimulus();
    pick_response();
    alloc_in(13, line, 9, 1);
    step();
    clear_stimulus();
    pick_response();
    step();
    check(waiter_part[10] == NUM_PART'(1 << 9) && waiter_part[11] == NUM_PART'(1 << 9),
          "partition 9 marks both earlier entries of partition 4");
    check(waiter_top[10] == '0 && waiter_top[11] == '0, "class 1 waiter sets no class 3 mark");
    clear_stimulus();
    pick_response();
    alloc_in(14, line, 2, 3);
    step();
    clear_stimulus();
    pick_response();
    step();
    check(waiter_part[10] == NUM_PART'((1 << 9) | (1 << 2)) && waiter_top[10] == NUM_PART'(1 << 2),
          "class 3 waiter of partition 2 marks the head");
    check(waiter_part[13] == NUM_PART'(1 << 2) && waiter_top[13] == NUM_PART'(1 << 2),
          "and the partition 9 entry");
    check(waiter_part[14] == '0 && waiter_top[14] == '0, "the tail is unmarked");
    drain();
  endtask

  // A retired entry's marks are gone, and an ID that is allocated again
  // starts with none.
  task automatic case_marks_cleared();
    line_t line = random_line();
    case_name = "marks_cleared";
    response_delay_max = 1;
    next_ready = 1'b1;
    clear_stimulus();
    alloc_in(20, line, 1, 0);
    step();
    clear_stimulus();
    alloc_in(21, line, 5, 3);
    step();
    idle(4);
    check(answered[20] && waiter_part[20] == NUM_PART'(1 << 5) && waiter_top[20] == NUM_PART'(1 << 5),
          "head of partition 1 marked by partition 5");
    clear_stimulus();
    next_retire = 1'b1;
    next_retire_id = 20;
    step();
    clear_stimulus();
    step();
    check(waiter_part[20] == '0 && waiter_top[20] == '0, "marks cleared on retire");
    clear_stimulus();
    alloc_in(20, line, 3, 0);
    step();
    clear_stimulus();
    step();
    check(waiter_part[20] == '0 && waiter_top[20] == '0, "new user of the ID starts unmarked");
    check(waiter_part[21] == NUM_PART'(1 << 3) && waiter_top[21] == '0, "new user marks its head");
    drain();
  endtask

  // An insert in the cycle its line's head retires does not mark the head,
  // so the ID's next user starts unmarked.
  task automatic case_marks_retiring();
    line_t line = random_line();
    case_name = "marks_retiring";
    response_delay_max = 1;
    next_ready = 1'b1;
    clear_stimulus();
    alloc_in(40, line, 6, 0);
    step();
    idle(4);
    check(answered[40], "head of partition 6 looked up");
    clear_stimulus();
    next_retire = 1'b1;
    next_retire_id = 40;
    alloc_in(41, line, 8, 3);
    step();
    clear_stimulus();
    step();
    check(waiter_part[40] == '0 && waiter_top[40] == '0, "retiring head left unmarked");
    clear_stimulus();
    alloc_in(40, line ^ line_t'(2), 6, 0);
    step();
    clear_stimulus();
    step();
    check(waiter_part[40] == '0 && waiter_top[40] == '0, "next user of the ID unmarked");
    drain();
  endtask

  // Many heads pile up behind a stalled filter and drain with random backpressure
  task automatic case_backpressure();
    case_name = "backpressure";
    response_delay_max = 8;
    next_ready = 1'b0;
    for (int id = 0; id < 60; id++) begin
      clear_stimulus();
      alloc_on(id, (id % 3 == 0) ? pool[id%POOL_LINES] : random_line());
      step();
    end
    for (int index = 0; index < 3000 && live_count() > 0; index++) begin
      int id;
      clear_stimulus();
      pick_response();
      next_ready = ($urandom_range(3) == 0);
      id = random_retire_candidate();
      if (id >= 0 && ($urandom_range(3) == 0)) begin
        next_retire = 1'b1;
        next_retire_id = id;
      end
      step();
    end
    drain();
  endtask

  // Random traffic on a small set of lines, with two resets in mid-traffic
  task automatic case_random();
    int low_left = 0;
    case_name = "random";
    response_delay_max = 12;
    for (int index = 0; index < RANDOM_CYCLES; index++) begin
      int id;
      if (index == RANDOM_CYCLES / 3 || index == (2 * RANDOM_CYCLES) / 3) begin
        reset_for(1 + $urandom_range(3));
      end
      clear_stimulus();
      if (low_left > 0) begin
        low_left--;
        next_ready = 1'b0;
      end else if ($urandom_range(15) == 0) begin
        low_left   = $urandom_range(40);
        next_ready = 1'b0;
      end else begin
        next_ready = $urandom_range(4) != 0;
      end
      pick_response();
      id = random_retire_candidate();
      if (id >= 0 && ($urandom_range(2) == 0)) begin
        next_retire = 1'b1;
        next_retire_id = id;
      end
      if ($urandom_range(9) < 6) begin
        id = random_free_id();
        if (id >= 0) begin
          alloc_on(id, ($urandom_range(9) == 0) ? random_line() : pool[$urandom_range(POOL_LINES-1
                   )]);
        end
      end
      if ($urandom_range(2) == 0) begin
        search_on(($urandom_range(4) == 0) ? random_line() : pool[$urandom_range(POOL_LINES-1)]);
      end
      step();
    end
    drain();
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    cycle = 0;
    checks = 0;
    total_lookups = 0;
    arrival_count = 0;
    case_name = "reset";

    // Lines of the pool differ from the first in one bit, at both ends of the line
    pool[0] = random_line();
    for (int index = 1; index < POOL_LINES; index++) begin
      automatic
      int
      bit_index = (index == 1) ? 0 : (index == 2) ? LINE_W - 1 : $urandom_range(
          LINE_W - 1
      );
      pool[index] = pool[0] ^ (line_t'(1) << bit_index);
    end

    next_ready = 1'b1;
    reset_for(4);
    case_latency();
    case_chain();
    case_interleaved();
    case_tail_retire();
    case_search();
    case_marks();
    case_marks_cleared();
    case_marks_retiring();
    case_backpressure();
    case_random();

    $display("tb_hazard: %0d cycles, %0d lookups checked", cycle, total_lookups);
    $display("tb_hazard: %0d passed, 0 failed", checks);
    $finish;
  end

endmodule

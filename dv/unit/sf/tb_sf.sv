// Snoop filter unit testbench
`timescale 1ns / 1ps

module tb_sf;

  import ahn_pkg::*;
  import sf_model_pkg::*;

  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned QUIET_LIMIT = 20_000;

  logic clk;
  logic rst_n;

  logic lookup_valid;
  sf_req_t lookup;
  logic lookup_ready;
  logic update_valid;
  sf_req_t update;
  logic update_ready;
  logic rsp_valid;
  sf_rsp_t rsp;
  logic victim_valid;
  victim_t victim;
  binv_slot_t [NUM_BINV-1:0] binv_slots;
  logic [NUM_BINV-1:0] binv_free;
  logic [NUM_BINV-1:0] binv_retire;
  logic init_done;
  sf_stat_t stat;
  sf_ctrl_t ctrl;
  err_event_t err;

  ahn_sf u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_lookup_valid(lookup_valid),
      .i_lookup      (lookup),
      .o_lookup_ready(lookup_ready),
      .i_update_valid(update_valid),
      .i_update      (update),
      .o_update_ready(update_ready),
      .o_rsp_valid   (rsp_valid),
      .o_rsp         (rsp),
      .o_victim_valid(victim_valid),
      .o_victim      (victim),
      .i_binv_slots  (binv_slots),
      .i_binv_free   (binv_free),
      .i_binv_retire (binv_retire),
      .o_init_done   (init_done),
      .o_stat        (stat),
      .i_ctrl        (ctrl),
      .o_err         (err)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------

  sf_model model;
  string case_name = "setup";
  int passed = 0;
  longint cycle = 0;
  longint last_progress = 0;
  int checks = 0;

  sf_req_t lookup_queue[$];
  sf_req_t update_queue[$];
  sf_req_t in_flight_lookup[int];
  sf_req_t in_flight_update[int];
  bit line_busy[line_t];
  bit id_busy[int];
  sf_rsp_t answer[int];
  longint answer_cycle[int];
  longint accept_cycle[int];
  int answer_order[$];
  int lookups_answered = 0;

  // Back-invalidation slots played by the testbench
  bit slot_busy[NUM_BINV];
  line_t slot_line[NUM_BINV];
  longint slot_retire_at[NUM_BINV];
  bit auto_retire = 1;
  int retire_min = 4;
  int retire_max = 40;
  int victims_seen = 0;
  int update_retries = 0;

  // Random traffic
  bit auto_update = 0;
  int update_percent = 30;
  line_t pool[$];

  // Coverage probes
  int drained_bypass_cycles = 0;
  int queue_full_cycles = 0;
  int park_cycles = 0;
  int same_set_double_cycles = 0;

  function automatic void fail(string message);
    $fatal(1, "tb_sf: FAIL %s: %s", case_name, message);
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  function automatic line_t make_line(int set, int tag, int slice = 5);
    line_t line;
    line = '0;
    line[SF_TAG_LSB-LINE_OFFSET_W+:SF_TAG_W] = SF_TAG_W'(tag);
    line[SF_SET_LSB-LINE_OFFSET_W+:SF_SET_W] = SF_SET_W'(set);
    line[SLICE_LSB-LINE_OFFSET_W+:SLICE_W] = SLICE_W'(slice);
    return line;
  endfunction

  function automatic int take_id();
    for (int attempt = 0; attempt < 1000; attempt++) begin
      int id = $urandom_range(0, NUM_REQ_ID - 1);
      if (!id_busy.exists(id)) begin
        id_busy[id] = 1;
        return id;
      end
    end
    for (int id = 0; id < NUM_REQ_ID; id++) begin
      if (!id_busy.exists(id)) begin
        id_busy[id] = 1;
        return id;
      end
    end
    return -1;
  endfunction

  function automatic int send_lookup(req_op_e opcode, int requester, line_t line,
                                     bit below_min = 0);
    sf_req_t req;
    int id;
    id = take_id();
    if (id < 0) fail("out of request IDs");
    if (line_busy.exists(line)) fail($sformatf("testbench sent two operations on line %h", line));
    req = '0;
    req.op = SF_OP_LOOKUP;
    req.id = id_t'(id);
    req.line = line;
    req.opcode = opcode;
    req.rn = rn_t'(requester);
    req.part_id = part_t'($urandom);
    req.below_min = below_min;
    line_busy[line] = 1;
    answer.delete(id);
    lookup_queue.push_back(req);
    return id;
  endfunction

  function automatic void send_update(int id, line_t line, sf_state_e state, int owner,
                                      rn_mask_t presence, bit record = 0);
    sf_req_t req;
    req = '0;
    req.op = SF_OP_UPDATE;
    req.id = id_t'(id);
    req.line = line;
    req.rn = rn_t'(owner);
    req.upd_state = state;
    req.upd_owner = rn_t'(owner);
    req.upd_presence = presence;
    req.upd_record = record;
    answer.delete(id);
    update_queue.push_back(req);
  endfunction

  function automatic void release_id(int id, line_t line);
    id_busy.delete(id);
    line_busy.delete(line);
  endfunction

  // ---------------------------------------------------------------------
  // Backdoor into the macro models
  // ---------------------------------------------------------------------

  typedef enum {
    HOOK_PEEK,
    HOOK_FLIP,
    HOOK_SCRAMBLE,
    HOOK_CHECK_INVALID
  } hook_e;

  event hook_go;
  int hook_done;
  hook_e hook_command;
  int hook_row;
  int hook_target;
  int hook_position;
  int hook_bad;
  logic [SF_COLUMN_W-1:0] hook_word[SF_BANKS][SF_WAYS][2];
  bit hook_known[SF_BANKS][SF_WAYS][2];
  logic [77:0] invalid_word;

  for (genvar bank = 0; bank < SF_BANKS; bank++) begin : g_hook_bank
    for (genvar way = 0; way < SF_WAYS; way++) begin : g_hook_way
      for (genvar column = 0; column < 2; column++) begin : g_hook_column
        localparam int TARGET = (bank * SF_WAYS + way) * 2 + column;
        always begin
          @(hook_go);
          case (hook_command)
            HOOK_FLIP: begin
              if (hook_target == TARGET) begin
                u_dut.u_array.g_bank[bank].g_way[way].g_column[column].u_ram.g_array.sim_flip_bit(
                    SF_ROW_W'(hook_row), 6'(hook_position));
              end
            end
            HOOK_SCRAMBLE: begin
              for (int row = 0; row < SF_ROWS; row++) begin
                for (int flips = $urandom_range(1, 3); flips > 0; flips--) begin
                  u_dut.u_array.g_bank[bank].g_way[way].g_column[column].u_ram.g_array.sim_flip_bit(
                      SF_ROW_W'(row), 6'($urandom_range(0, SF_COLUMN_W - 1)));
                end
              end
            end
            HOOK_CHECK_INVALID: begin
              for (int row = 0; row < SF_ROWS; row++) begin
                if (!u_dut.u_array.g_bank[bank].g_way[way].g_column[column].u_ram.g_array.storage.exists(
                        SF_ROW_W'(row)
                    ) || u_dut.u_array.g_bank[bank].g_way[way].g_column[
                        column].u_ram.g_array.storage[SF_ROW_W'(row)] !=
                        invalid_word[column*SF_COLUMN_W+:SF_COLUMN_W]) begin
                  hook_bad++;
                end
              end
            end
            default: begin
            end
          endcase
          hook_known[bank][way][column] =
              u_dut.u_array.g_bank[bank].g_way[way].g_column[column].u_ram.g_array.storage.exists(
              SF_ROW_W'(hook_row));
          if (hook_known[bank][way][column]) begin
            hook_word[bank][way][column] =
                u_dut.u_array.g_bank[bank].g_way[way].g_column[column].u_ram.g_array.storage[SF_ROW_W'(hook_row)];
          end
          hook_done++;
        end
      end
    end
  end

  task automatic hook_run(hook_e command, int row, int target = 0, int position = 0);
    hook_command = command;
    hook_row = row;
    hook_target = target;
    hook_position = position;
    hook_done = 0;
    ->hook_go;
    wait (hook_done == SF_BANKS * SF_WAYS * 2);
    #1ps;
  endtask

  task automatic peek_set(int set, output logic [77:0] words[SF_WAYS]);
    int bank = set % 2;
    hook_run(HOOK_PEEK, set / 2);
    for (int way = 0; way < SF_WAYS; way++) begin
      if (!hook_known[bank][way][0] || !hook_known[bank][way][1])
        fail($sformatf("set %0d way %0d never written", set, way));
      words[way] = {hook_word[bank][way][1], hook_word[bank][way][0]};
    end
  endtask

  // Flip one bit of the 78-bit word of a way
  task automatic flip_bit(int set, int way, int position);
    hook_run(HOOK_FLIP, set / 2, ((set % 2) * SF_WAYS + way) * 2 + position / SF_COLUMN_W,
             position % SF_COLUMN_W);
  endtask

  // Way that holds a line, from the macro contents
  task automatic find_way(line_t line, output int found);
    logic [77:0] words[SF_WAYS];
    logic [68:0] data;
    sf_entry_t entry;
    found = -1;
    peek_set(int'(line_set(line)), words);
    for (int way = 0; way < SF_WAYS; way++) begin
      if (sf_code::decode(words[way], data) != 2) begin
        entry = sf_entry_t'(data);
        if (entry.state != SF_I && entry.tag == line_tag(line)) found = way;
      end
    end
  endtask

  task automatic find_free_way(int set, output int found);
    logic [77:0] words[SF_WAYS];
    logic [68:0] data;
    sf_entry_t entry;
    found = -1;
    peek_set(set, words);
    for (int way = SF_WAYS - 1; way >= 0; way--) begin
      if (sf_code::decode(words[way], data) == 0) begin
        entry = sf_entry_t'(data);
        if (entry.state == SF_I) found = way;
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // Cycle loop: sample at the falling edge, drive after the rising edge
  // ---------------------------------------------------------------------

  bit lookup_taken;
  bit update_taken;
  bit victim_pending;
  victim_t victim_held;

  task automatic handle_response();
    string problem;
    int set;
    if (rsp.op == SF_OP_LOOKUP) begin
      sf_req_t req;
      if (!in_flight_lookup.exists(int'(rsp.id)))
        fail($sformatf("answer for unknown lookup ID %0d", rsp.id));
      req = in_flight_lookup[int'(rsp.id)];
      in_flight_lookup.delete(int'(rsp.id));
      for (int slot = 0; slot < NUM_BINV; slot++) begin
        if (slot_busy[slot] && slot_line[slot] == req.line)
          fail($sformatf("lookup of line %h answered while slot %0d holds it", req.line, slot));
      end
      set = int'(line_set(req.line));
      problem = model.take_damage(set, err.valid, err, stat.corrected);
      if (problem != "") fail(problem);
      problem = model.lookup(req, rsp, victim_valid, victim);
      if (problem != "") fail(problem);
      checks++;
      answer[int'(rsp.id)] = rsp;
      answer_cycle[int'(rsp.id)] = cycle;
      answer_order.push_back(int'(rsp.id));
      lookups_answered++;
      if (auto_update && ($urandom_range(0, 99) < update_percent)) begin
        send_update(int'(rsp.id), req.line, sf_state_e'($urandom_range(0, 3)), $urandom_range(
                    0, NUM_RN - 1), rn_mask_t'($urandom) & rn_mask_t'($urandom));
      end else if (auto_update) begin
        release_id(int'(rsp.id), req.line);
      end
    end else begin
      sf_req_t req;
      if (!in_flight_update.exists(int'(rsp.id)))
        fail($sformatf("answer for unknown update ID %0d", rsp.id));
      req = in_flight_update[int'(rsp.id)];
      in_flight_update.delete(int'(rsp.id));
      set = int'(line_set(req.line));
      problem = model.take_damage(set, err.valid, err, stat.corrected);
      if (problem != "") fail(problem);
      problem = model.update(req, rsp, victim_valid, victim);
      if (problem != "") fail(problem);
      checks++;

      // A retried update is sent again, as the tracker does
      if (rsp.retry) begin
        update_retries++;
        update_queue.push_back(req);
        return;
      end
      answer[int'(rsp.id)] = rsp;
      answer_cycle[int'(rsp.id)] = cycle;
      if (auto_update) release_id(int'(rsp.id), req.line);
    end
  endtask

  initial begin
    lookup_valid = 1'b0;
    lookup = '0;
    update_valid = 1'b0;
    update = '0;
    binv_slots = '0;
    binv_free = '1;
    binv_retire = '0;
    ctrl = '0;
    forever begin
      @(negedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) fail("watchdog");
      if (rst_n !== 1'b1) continue;

      lookup_taken = lookup_valid && lookup_ready;
      update_taken = update_valid && update_ready;
      if (lookup_taken) begin
        in_flight_lookup[int'(lookup.id)] = lookup;
        accept_cycle[int'(lookup.id)] = cycle;
      end
      if (update_taken) begin
        in_flight_update[int'(update.id)] = update;
        accept_cycle[int'(update.id)] = cycle;
      end

      victim_pending = 1'b0;
      if (victim_valid) begin
        if (!rsp_valid) fail("victim without an answer");
        if (slot_busy[victim.slot]) fail($sformatf("victim given to busy slot %0d", victim.slot));
        victim_pending = 1'b1;
        victim_held = victim;
        victims_seen++;
      end

      if (rsp_valid) begin
        handle_response();
        last_progress = cycle;
      end else if (err.valid) begin
        // An error found by a lookup that parks or by a poison clear
        string problem;
        problem = model.take_damage(int'(err.addr[21:10]), err.valid, err, stat.corrected);
        if (problem != "") fail(problem);
      end else if (stat.corrected) begin
        fail("corrected pulse without an answer");
      end

      if (u_dut.s3_valid_r && (|u_dut.u_s3.u_match.source_match[ahn_sf_pkg::SF_SOURCES-1-:SF_DRAIN_VISIBLE]))
        drained_bypass_cycles++;
      if (u_dut.queue_full) queue_full_cycles++;
      if (u_dut.s4_valid_r && u_dut.s4_park_r) park_cycles++;
      if (u_dut.s3_valid_r && u_dut.s4_valid_r && u_dut.s4_new_double_r
          && (u_dut.s3_op_r.set == u_dut.s4_op_r.set))
        same_set_double_cycles++;

      @(posedge clk);
      #1;

      // Slots
      binv_retire = '0;
      if (victim_pending) begin
        slot_busy[victim_held.slot] = 1;
        slot_line[victim_held.slot] = victim_held.line;
        slot_retire_at[victim_held.slot] = auto_retire ?
            cycle + $urandom_range(retire_min, retire_max) : -1;
      end
      for (int slot = 0; slot < NUM_BINV; slot++) begin
        if (slot_busy[slot] && slot_retire_at[slot] >= 0 && slot_retire_at[slot] <= cycle) begin
          slot_busy[slot]   = 0;
          binv_retire[slot] = 1'b1;
        end
        binv_slots[slot].valid = slot_busy[slot];
        binv_slots[slot].line = slot_line[slot];
        binv_free[slot] = !slot_busy[slot];
      end

      // Requests
      if (lookup_taken) begin
        lookup_valid = 1'b0;
      end
      if (update_taken) begin
        update_valid = 1'b0;
      end
      if (!lookup_valid && lookup_queue.size() > 0) begin
        lookup = lookup_queue.pop_front();
        lookup_valid = 1'b1;
      end
      if (!update_valid && update_queue.size() > 0) begin
        update = update_queue.pop_front();
        update_valid = 1'b1;
      end
      ctrl = '0;
    end
  end

  // ---------------------------------------------------------------------
  // Helpers for the cases
  // ---------------------------------------------------------------------

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  function automatic bit idle();
    return lookup_queue.size() == 0 && update_queue.size() == 0 && !lookup_valid && !update_valid
        && in_flight_lookup.size() == 0 && in_flight_update.size() == 0;
  endfunction

  task automatic wait_idle();
    longint start = cycle;
    while (!idle()) begin
      @(negedge clk);
      if (cycle - last_progress > QUIET_LIMIT && cycle - start > QUIET_LIMIT)
        fail($sformatf(
             "no progress, %0d lookups and %0d updates in flight",
             in_flight_lookup.size(),
             in_flight_update.size()
             ));
    end
    wait_cycles(8);
  endtask

  task automatic wait_answer(int id);
    longint start = cycle;
    while (!answer.exists(
        id
    )) begin
      @(negedge clk);
      if (cycle - start > QUIET_LIMIT) fail($sformatf("no answer for ID %0d", id));
    end
  endtask

  task automatic lookup_now(req_op_e opcode, int requester, line_t line, output sf_rsp_t result);
    int id;
    id = send_lookup(opcode, requester, line);
    wait_answer(id);
    result = answer[id];
    release_id(id, line);
  endtask

  task automatic update_now(line_t line, sf_state_e state, int owner, rn_mask_t presence,
                            output sf_rsp_t result, input bit record = 0);
    int id;
    id = take_id();
    line_busy[line] = 1;
    send_update(id, line, state, owner, presence, record);
    wait_answer(id);
    result = answer[id];
    release_id(id, line);
  endtask

  task automatic retire_all_slots();
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      if (slot_busy[slot]) slot_retire_at[slot] = cycle;
    end
    wait_cycles(3);
  endtask

  task automatic do_reset(int cycles_low);
    rst_n = 1'b0;
    wait_cycles(cycles_low);
    @(posedge clk);
    #1;
    lookup_queue.delete();
    update_queue.delete();
    in_flight_lookup.delete();
    in_flight_update.delete();
    line_busy.delete();
    id_busy.delete();
    lookup_valid = 1'b0;
    update_valid = 1'b0;
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      slot_busy[slot]  = 0;
      binv_slots[slot] = '0;
    end
    binv_free   = '1;
    binv_retire = '0;
    model.reset();
    rst_n = 1'b1;
  endtask

  // Cycles from reset release to o_init_done, and every row Invalid after
  task automatic check_init(string what);
    int waited = 0;
    forever begin
      @(negedge clk);
      if (init_done) break;
      if (lookup_ready || update_ready) fail("request accepted during initialization");
      waited++;
      if (waited > SF_INIT_CYCLES + 10) fail("initialization did not finish");
    end
    check(waited == SF_INIT_CYCLES, $sformatf(
          "%s took %0d cycles, expected %0d", what, waited, SF_INIT_CYCLES));
    invalid_word = sf_code::encode('0);
    hook_bad = 0;
    hook_run(HOOK_CHECK_INVALID, 0);
    check(hook_bad == 0, $sformatf(
          "%0d macro words are not an encoded Invalid entry after %s", hook_bad, what));
  endtask

  task automatic finish_case();
    wait_idle();
    retire_all_slots();
    wait_idle();
    check(!stat.poison_overflow || model.overflow, "poison overflow flag set unexpectedly");
    $display("tb_sf: PASS %s (%0d checks so far)", case_name, checks);
    passed++;
  endtask

  // Fill a set with lines of the given tags, each read by one requester
  task automatic fill_set(int set, int first_tag, int count);
    sf_rsp_t result;
    for (int index = 0; index < count; index++) begin
      lookup_now(REQ_READ_SHARED, index % NUM_RN, make_line(set, first_tag + index), result);
    end
  endtask

  task automatic verify_lines(line_t lines[$]);
    sf_rsp_t result;
    foreach (lines[index]) begin
      lookup_now(REQ_READ_NO_SNP, 0, lines[index], result);
    end
  endtask

  typedef struct {
    sf_state_e state;
    int owner;
    rn_mask_t presence;
  } start_t;

  `include "tb_sf_cases.svh"

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model = new;
    rst_n = 1'b0;
    // Let the backdoor processes reach their event wait first
    wait_cycles(2);
    run_cases();
    $display("tb_sf: %0d passed, 0 failed", passed);
    $finish;
  end

endmodule

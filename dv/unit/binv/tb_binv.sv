// Back-invalidation unit testbench
module tb_binv;
  import ahn_pkg::*;

  localparam int unsigned RANDOM_CYCLES = 40000;
  localparam int unsigned RESET_CYCLE = 20000;
  localparam int unsigned DRAIN_LIMIT = 2000;
  localparam int unsigned MAX_DELAY = 24;
  localparam qos_t HOME_QOS = {CLASS_W'(TOP_CLASS), 2'b00};

  typedef enum {
    M_FREE,
    M_SEARCH,
    M_ANSWER,
    M_WAIT,
    M_SNOOP,
    M_EMPTY,
    M_SNOOP_OUT,
    M_MEMORY,
    M_MEMORY_OUT
  } model_state_e;

  typedef struct {
    model_state_e state;
    line_t        line;
    rn_mask_t     presence;
    id_t          head;
    bit           partial;
    int           delay;
  } model_slot_t;

  logic                          clk;
  logic                          rst_n;
  logic                          victim_valid;
  victim_t                       victim;
  binv_slot_t     [NUM_BINV-1:0] slots;
  logic           [NUM_BINV-1:0] free;
  logic           [NUM_BINV-1:0] slot_retire;
  logic                          search_valid;
  hazard_search_t                search;
  logic                          found_valid;
  hazard_found_t                 found;
  logic                          retire_valid;
  retire_t                       retire;
  logic                          snp_job_valid;
  snp_job_t                      snp_job;
  logic                          snp_job_ready;
  logic                          snp_done_valid;
  snp_done_t                     snp_done;
  logic                          mem_req_valid;
  mem_req_t                      mem_req;
  logic                          mem_req_ready;
  logic                          mem_done_valid;
  mem_done_t                     mem_done;
  logic                          db_clear_valid;
  id_t                           db_clear_id;

  ahn_binv dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_victim_valid  (victim_valid),
      .i_victim        (victim),
      .o_slots         (slots),
      .o_free          (free),
      .o_slot_retire   (slot_retire),
      .o_search_valid  (search_valid),
      .o_search        (search),
      .i_found_valid   (found_valid),
      .i_found         (found),
      .i_retire_valid  (retire_valid),
      .i_retire        (retire),
      .o_snp_job_valid (snp_job_valid),
      .o_snp_job       (snp_job),
      .i_snp_job_ready (snp_job_ready),
      .i_snp_done_valid(snp_done_valid),
      .i_snp_done      (snp_done),
      .o_mem_req_valid (mem_req_valid),
      .o_mem_req       (mem_req),
      .i_mem_req_ready (mem_req_ready),
      .i_mem_done_valid(mem_done_valid),
      .i_mem_done      (mem_done),
      .o_db_clear_valid(db_clear_valid),
      .o_db_clear_id   (db_clear_id)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  model_slot_t model[NUM_BINV];
  logic [NUM_BINV-1:0] want_retire;
  bit want_clear;
  binv_t want_clear_slot;
  bit traffic;
  bit force_victim;
  int checks;
  longint cycle;
  line_t next_line;

  // Case counts, each must be reached
  int seen_wait;
  int seen_same_cycle_retire;
  int seen_no_holder;
  int seen_clean;
  int seen_dirty_full;
  int seen_dirty_partial;
  int seen_error_dirty;
  int seen_all_busy;
  int seen_other_ids;
  int seen_job_stall;
  int seen_memory_stall;

  function automatic id_t slot_id(input int slot);
    return id_t'(BINV_ID_BASE + slot);
  endfunction

  function automatic bit chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  task automatic check(input bit condition, input string what);
    if (!condition) $fatal(1, "tb_binv: cycle %0d: %s", cycle, what);
    checks++;
  endtask

  function automatic bit head_waited(input id_t id);
    foreach (model[slot]) begin
      if (model[slot].state == M_WAIT && model[slot].head == id) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic model_reset();
    foreach (model[slot]) model[slot].state = M_FREE;
    want_retire = '0;
    want_clear = 1'b0;
  endtask

  // Outputs seen in this cycle, against the model
  task automatic check_outputs();
    logic [NUM_BINV-1:0] searching;
    logic [NUM_BINV-1:0] snooping;
    logic [NUM_BINV-1:0] writing;
    int busy;

    busy = 0;
    foreach (model[slot]) begin
      check(free[slot] == (model[slot].state == M_FREE), $sformatf("slot %0d free flag", slot));
      check(slots[slot].valid == (model[slot].state != M_FREE), $sformatf("slot %0d valid", slot));
      if (model[slot].state != M_FREE) begin
        check(slots[slot].line == model[slot].line, $sformatf("slot %0d line", slot));
        busy++;
      end
      searching[slot] = model[slot].state == M_SEARCH;
      snooping[slot] = model[slot].state == M_SNOOP;
      writing[slot] = model[slot].state == M_MEMORY;
    end
    if (busy == NUM_BINV) seen_all_busy++;

    check(slot_retire == want_retire,
          $sformatf("retire pulses %b, expected %b", slot_retire, want_retire));
    check(db_clear_valid == want_clear, "buffer line clear after a victim");
    if (want_clear) check(db_clear_id == slot_id(int'(want_clear_slot)), "buffer line clear ID");

    check(search_valid == (searching != '0), "search requested exactly while a slot searches");
    if (search_valid) begin
      check(searching[search.slot], $sformatf("search from slot %0d, which is not searching", search.slot));
      check(search.line == model[search.slot].line, "search line");
    end

    check(snp_job_valid == (snooping != '0), "snoop job offered exactly while a slot may snoop");
    if (snp_job_valid) begin
      int slot;
      slot = int'(snp_job.id) - BINV_ID_BASE;
      check(slot >= 0 && slot < NUM_BINV && snooping[slot], $sformatf("snoop job ID %0d", snp_job.id));
      check(snp_job.line == model[slot].line, "snoop job line");
      check(snp_job.opcode == SNP_CLEAN_INVALID, "snoop job opcode");
      check(snp_job.targets == model[slot].presence, "snoop job targets every holder");
      check(snp_job.qos == HOME_QOS, "snoop job QoS");
      check(!snp_job.fwd_valid && !snp_job.ret_to_src, "snoop job forwards nothing");
    end

    check(mem_req_valid == (writing != '0), "memory write offered exactly while a slot has dirty data");
    if (mem_req_valid) begin
      int slot;
      slot = int'(mem_req.id) - BINV_ID_BASE;
      check(slot >= 0 && slot < NUM_BINV && writing[slot], $sformatf("memory write ID %0d", mem_req.id));
      check(mem_req.op == (model[slot].partial ? MEM_WRITE_PTL : MEM_WRITE_FULL), "memory write operation");
      check(mem_req.line == model[slot].line, "memory write line");
      check(mem_req.bypass_tokens, "memory write bypasses the token buckets");
      check(mem_req.qos == HOME_QOS, "memory write QoS");
      check(mem_req.return_resp == RESP_I, "memory write return state");
    end
  endtask

  // Inputs for the next edge, and the model after it
  task automatic drive_inputs();
    model_slot_t next[NUM_BINV];
    logic [NUM_BINV-1:0] next_retire;
    bit retire_taken;

    next = model;
    next_retire = '0;
    retire_taken = 1'b0;
    victim_valid = 1'b0;
    victim = '0;
    found_valid = 1'b0;
    found = '0;
    retire_valid = 1'b0;
    retire = '0;
    snp_done_valid = 1'b0;
    snp_done = '0;
    mem_done_valid = 1'b0;
    mem_done = '0;
    snp_job_ready = chance(70);
    mem_req_ready = chance(70);
    want_clear = 1'b0;

    // Searches answered one cycle later
    foreach (model[slot]) begin
      if (model[slot].state == M_SEARCH && search_valid && search.slot == binv_t'(slot)) begin
        next[slot].state = M_ANSWER;
      end
    end
    foreach (model[slot]) begin
      if (model[slot].state == M_ANSWER) begin
        id_t head;
        bit hit;
        bit same_cycle;
        do head = id_t'($urandom_range(BINV_ID_BASE - 1)); while (head_waited(head));
        hit = chance(60);
        same_cycle = hit && chance(15);
        found_valid = 1'b1;
        found.slot = binv_t'(slot);
        found.hit = hit;
        found.id = head;
        if (same_cycle) begin
          retire_valid = 1'b1;
          retire.id = head;
          retire_taken = 1'b1;
          seen_same_cycle_retire++;
        end
        if (hit && !same_cycle) begin
          next[slot].state = M_WAIT;
          next[slot].head = head;
          seen_wait++;
        end else begin
          next[slot].state = (model[slot].presence == '0) ? M_EMPTY : M_SNOOP;
        end
      end
    end

    // Head retirements, waited on or not
    if (!retire_taken && chance(30)) begin
      int waiting[$];
      foreach (model[slot]) if (model[slot].state == M_WAIT) waiting.push_back(slot);
      retire_valid = 1'b1;
      if (waiting.size() > 0 && chance(50)) begin
        retire.id = model[waiting[$urandom_range(waiting.size() - 1)]].head;
      end else begin
        do retire.id = id_t'($urandom_range(BINV_ID_BASE - 1));
        while (found_valid && found.hit && retire.id == found.id);
      end
    end
    if (retire_valid) begin
      foreach (model[slot]) begin
        if (model[slot].state == M_WAIT && model[slot].head == retire.id) next[slot].state = M_SNOOP;
      end
    end
    foreach (next[slot]) begin
      if (next[slot].state == M_SNOOP && next[slot].presence == '0) next[slot].state = M_EMPTY;
    end

    // Nobody to snoop: the slot frees one cycle after it would snoop
    foreach (model[slot]) begin
      if (model[slot].state == M_EMPTY) begin
        next[slot].state = M_FREE;
        next_retire[slot] = 1'b1;
        seen_no_holder++;
      end
    end

    // Snoop jobs and memory writes taken
    if (snp_job_valid && snp_job_ready) begin
      int slot;
      slot = int'(snp_job.id) - BINV_ID_BASE;
      next[slot].state = M_SNOOP_OUT;
      next[slot].delay = $urandom_range(MAX_DELAY);
    end else if (snp_job_valid) begin
      seen_job_stall++;
    end
    if (mem_req_valid && mem_req_ready) begin
      int slot;
      slot = int'(mem_req.id) - BINV_ID_BASE;
      next[slot].state = M_MEMORY_OUT;
      next[slot].delay = $urandom_range(MAX_DELAY);
    end else if (mem_req_valid) begin
      seen_memory_stall++;
    end

    // One snoop done per cycle, from a slot or from a tracker ID
    begin
      int ready[$];
      foreach (model[slot]) begin
        if (model[slot].state == M_SNOOP_OUT) begin
          if (model[slot].delay > 0) next[slot].delay = model[slot].delay - 1;
          else ready.push_back(slot);
        end
      end
      if (ready.size() > 0) begin
        int slot;
        slot = ready[$urandom_range(ready.size() - 1)];
        snp_done_valid = 1'b1;
        snp_done.id = slot_id(slot);
        snp_done.holders = model[slot].presence;
        snp_done.data_valid = chance(70);
        snp_done.data_dirty = snp_done.data_valid && chance(70);
        snp_done.data_full = chance(60);
        snp_done.err = chance(10);
        if (snp_done.data_valid && snp_done.data_dirty && !snp_done.err) begin
          next[slot].state = M_MEMORY;
          next[slot].partial = !snp_done.data_full;
          if (snp_done.data_full) seen_dirty_full++;
          else seen_dirty_partial++;
        end else begin
          next[slot].state = M_FREE;
          next_retire[slot] = 1'b1;
          if (snp_done.err && snp_done.data_dirty) seen_error_dirty++;
          else seen_clean++;
        end
      end else if (chance(20)) begin
        snp_done_valid = 1'b1;
        snp_done.id = id_t'($urandom_range(BINV_ID_BASE - 1));
        snp_done.data_valid = 1'b1;
        snp_done.data_dirty = 1'b1;
        snp_done.data_full = 1'b1;
        seen_other_ids++;
      end
    end

    // One memory done per cycle, from a slot or from a tracker ID
    begin
      int ready[$];
      foreach (model[slot]) begin
        if (model[slot].state == M_MEMORY_OUT) begin
          if (model[slot].delay > 0) next[slot].delay = model[slot].delay - 1;
          else ready.push_back(slot);
        end
      end
      if (ready.size() > 0) begin
        int slot;
        slot = ready[$urandom_range(ready.size() - 1)];
        mem_done_valid = 1'b1;
        mem_done.id = slot_id(slot);
        mem_done.op = model[slot].partial ? MEM_WRITE_PTL : MEM_WRITE_FULL;
        mem_done.err = chance(10);
        next[slot].state = M_FREE;
        next_retire[slot] = 1'b1;
      end else if (chance(20)) begin
        mem_done_valid = 1'b1;
        mem_done.id = id_t'($urandom_range(BINV_ID_BASE - 1));
        mem_done.op = MEM_WRITE_FULL;
        seen_other_ids++;
      end
    end

    // A victim into a slot free now
    if (traffic && (force_victim || chance(25))) begin
      int open[$];
      foreach (model[slot]) if (model[slot].state == M_FREE) open.push_back(slot);
      if (open.size() > 0) begin
        int slot;
        slot = open[$urandom_range(open.size() - 1)];
        victim_valid = 1'b1;
        victim.slot = binv_t'(slot);
        victim.line = next_line;
        victim.state = sf_state_e'($urandom_range(3));
        victim.owner = rn_t'($urandom);
        victim.presence = chance(20) ? '0 : rn_mask_t'({$urandom, $urandom});
        next_line = next_line + line_t'($urandom_range(1, 4096));
        next[slot].state = M_SEARCH;
        next[slot].line = victim.line;
        next[slot].presence = victim.presence;
        want_clear = 1'b1;
        want_clear_slot = binv_t'(slot);
      end
    end

    model = next;
    want_retire = next_retire;
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    checks = 0;
    cycle = 0;
    next_line = line_t'(46'h1234);
    traffic = 1'b1;
    force_victim = 1'b0;

    rst_n = 1'b0;
    victim_valid = 1'b0;
    victim = '0;
    found_valid = 1'b0;
    found = '0;
    retire_valid = 1'b0;
    retire = '0;
    snp_job_ready = 1'b0;
    snp_done_valid = 1'b0;
    snp_done = '0;
    mem_req_ready = 1'b0;
    mem_done_valid = 1'b0;
    mem_done = '0;
    model_reset();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Random traffic, with a reset in the middle while slots are busy
    repeat (RANDOM_CYCLES) begin
      @(negedge clk);
      cycle++;
      check_outputs();
      if (cycle == longint'(RESET_CYCLE)) begin
        check(free != '1, "slots busy when the reset comes");
        rst_n = 1'b0;
        victim_valid = 1'b0;
        found_valid = 1'b0;
        retire_valid = 1'b0;
        snp_done_valid = 1'b0;
        mem_done_valid = 1'b0;
        repeat (3) @(negedge clk);
        cycle++;
        rst_n = 1'b1;
        model_reset();
        check_outputs();
        force_victim = 1'b1;
        drive_inputs();
        force_victim = 1'b0;
        check(victim_valid, "a victim in the first cycle after the reset");
      end else begin
        drive_inputs();
      end
    end

    // Drain
    traffic = 1'b0;
    begin
      int waited;
      waited = 0;
      while (free != '1 || want_retire != '0) begin
        @(negedge clk);
        cycle++;
        check_outputs();
        drive_inputs();
        if (++waited > DRAIN_LIMIT) $fatal(1, "tb_binv: slots still busy after the drain");
      end
    end
    @(negedge clk);
    cycle++;
    check_outputs();

    check(seen_wait > 0, "a slot waited on a head");
    check(seen_same_cycle_retire > 0, "a head retired in its search answer cycle");
    check(seen_no_holder > 0, "a victim without holders");
    check(seen_clean > 0, "a snoop without dirty data");
    check(seen_dirty_full > 0, "a full dirty line written");
    check(seen_dirty_partial > 0, "a partial dirty line written");
    check(seen_error_dirty > 0, "dirty data with a snoop error not written");
    check(seen_all_busy > 0, "all slots busy at once");
    check(seen_other_ids > 0, "responses of tracker IDs ignored");
    check(seen_job_stall > 0, "a snoop job held without ready");
    check(seen_memory_stall > 0, "a memory write held without ready");
    $display("tb_binv: waits %0d, same-cycle retires %0d, no holder %0d, clean %0d, dirty full %0d, partial %0d, error %0d",
             seen_wait, seen_same_cycle_retire, seen_no_holder, seen_clean, seen_dirty_full,
             seen_dirty_partial, seen_error_dirty);
    $display("tb_binv: %0d passed, 0 failed", checks);
    $finish;
  end

endmodule

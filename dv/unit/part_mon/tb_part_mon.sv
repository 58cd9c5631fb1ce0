// Partition monitor unit testbench: random admissions, retirements and
// memory requests against a counting model, with snapshots and clears.
module tb_part_mon;
  import ahn_pkg::*;

  localparam int unsigned CYCLES = 60000;

  logic     clk;
  logic     rst_n;
  logic     alloc_valid;
  alloc_t   alloc;
  logic     retire_valid;
  retire_t  retire;
  logic     issue_valid;
  mem_req_t issue;
  logic     snapshot;
  logic     clear;
  logic [NUM_PART-1:0][ID_W-1:0] trackers;
  logic [NUM_PART-1:0][ID_W-1:0] trackers_peak;
  logic [NUM_PART-1:0][    31:0] reads;
  logic [NUM_PART-1:0][    31:0] writes;

  ahn_part_mon dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_alloc_valid  (alloc_valid),
      .i_alloc        (alloc),
      .i_retire_valid (retire_valid),
      .i_retire       (retire),
      .i_issue_valid  (issue_valid),
      .i_issue        (issue),
      .i_snapshot     (snapshot),
      .i_clear        (clear),
      .o_trackers     (trackers),
      .o_trackers_peak(trackers_peak),
      .o_reads        (reads),
      .o_writes       (writes)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Model: live counts and the snapshot software would read
  int unsigned live_trackers[NUM_PART];
  int unsigned live_peak    [NUM_PART];
  int unsigned live_reads   [NUM_PART];
  int unsigned live_writes  [NUM_PART];
  int unsigned snap_trackers[NUM_PART];
  int unsigned snap_peak    [NUM_PART];
  int unsigned snap_reads   [NUM_PART];
  int unsigned snap_writes  [NUM_PART];
  bit          held         [NUM_REQ_ID];
  part_t       held_part    [NUM_REQ_ID];
  int unsigned passed;

  task automatic check_snapshot(input longint cycle);
    for (int p = 0; p < NUM_PART; p++) begin
      if (trackers[p] != ID_W'(snap_trackers[p]) || trackers_peak[p] != ID_W'(snap_peak[p]) ||
          reads[p] != snap_reads[p] || writes[p] != snap_writes[p]) begin
        $fatal(1, "tb_part_mon: cycle %0d partition %0d: seen %0d/%0d/%0d/%0d, expected %0d/%0d/%0d/%0d",
               cycle, p, trackers[p], trackers_peak[p], reads[p], writes[p], snap_trackers[p],
               snap_peak[p], snap_reads[p], snap_writes[p]);
      end
    end
    passed++;
  endtask

  initial begin
    passed = 0;
    rst_n = 1'b0;
    alloc_valid = 1'b0;
    alloc = '0;
    retire_valid = 1'b0;
    retire = '0;
    issue_valid = 1'b0;
    issue = '0;
    snapshot = 1'b0;
    clear = 1'b0;
    for (int p = 0; p < NUM_PART; p++) begin
      live_trackers[p] = 0;
      live_peak[p] = 0;
      live_reads[p] = 0;
      live_writes[p] = 0;
      snap_trackers[p] = 0;
      snap_peak[p] = 0;
      snap_reads[p] = 0;
      snap_writes[p] = 0;
    end
    for (int id = 0; id < NUM_REQ_ID; id++) held[id] = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    #1 check_snapshot(0);

    for (longint cycle = 1; cycle <= CYCLES; cycle++) begin
      int id;
      bit do_snapshot;
      bit do_clear;

      // Stimulus for this cycle
      alloc_valid = 1'b0;
      retire_valid = 1'b0;
      issue_valid = 1'b0;
      id = $urandom_range(0, NUM_REQ_ID - 1);
      if (!held[id] && $urandom_range(0, 99) < 45) begin
        alloc_valid = 1'b1;
        alloc = '0;
        alloc.id = id_t'(id);
        alloc.part_id = part_t'($urandom_range(0, 3) == 0 ? $urandom_range(0, 15) : 2);
      end
      id = $urandom_range(0, NUM_REQ_ID - 1);
      if (held[id] && !(alloc_valid && alloc.id == id_t'(id)) && $urandom_range(0, 99) < 50) begin
        retire_valid = 1'b1;
        retire = '0;
        retire.id = id_t'(id);
        retire.part_id = held_part[id];
      end
      if ($urandom_range(0, 99) < 50) begin
        issue_valid = 1'b1;
        issue = '0;
        issue.op = mem_op_e'($urandom_range(0, 3));
        issue.part_id = part_t'($urandom_range(0, 15));
        issue.bypass_tokens = ($urandom_range(0, 9) == 0);
      end
      do_snapshot = ($urandom_range(0, 199) == 0);
      do_clear = ($urandom_range(0, 399) == 0);
      snapshot = do_snapshot;
      clear = do_clear;

      // Model: the snapshot takes the values before this cycle's events
      if (do_snapshot) begin
        snap_trackers = live_trackers;
        snap_peak = live_peak;
        snap_reads = live_reads;
        snap_writes = live_writes;
      end
      if (do_clear) begin
        for (int p = 0; p < NUM_PART; p++) begin
          live_reads[p] = 0;
          live_writes[p] = 0;
        end
      end
      if (alloc_valid) begin
        held[alloc.id] = 1'b1;
        held_part[alloc.id] = alloc.part_id;
        live_trackers[alloc.part_id]++;
      end
      if (retire_valid) begin
        held[retire.id] = 1'b0;
        live_trackers[retire.part_id]--;
      end
      if (issue_valid && !issue.bypass_tokens) begin
        if (issue.op inside {MEM_READ_DMT, MEM_READ_HOME}) live_reads[issue.part_id]++;
        else live_writes[issue.part_id]++;
      end
      for (int p = 0; p < NUM_PART; p++) begin
        if (do_clear || live_trackers[p] > live_peak[p]) live_peak[p] = live_trackers[p];
      end

      @(posedge clk);
      #1 check_snapshot(cycle);
    end

    $display("tb_part_mon: %0d passed, 0 failed", passed);
    $finish;
  end

endmodule

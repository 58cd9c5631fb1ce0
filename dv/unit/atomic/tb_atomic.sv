// Far atomic unit and operand store testbench
module tb_atomic;
  import ahn_pkg::*;
  import ahn_atomic_pkg::*;

  import "DPI-C" function void atomic_ref(
    input int opcode,
    input int size,
    input int offset,
    input bit [2*DATA_W-1:0] line,
    input bit [2*DATA_W-1:0] operand,
    input bit line_err,
    input bit operand_err,
    output bit [2*DATA_W-1:0] data,
    output bit [2*BE_W-1:0] write_be,
    output bit [2*DATA_W-1:0] old_data,
    output bit [2*BE_W-1:0] target_be
  );

  localparam longint WATCHDOG_CYCLES = 3000000;
  localparam int unsigned RANDOM_OPS = 150000;
  localparam int unsigned STORE_CYCLES = 60000;
  localparam int unsigned STORE_RESET_PERIOD = 5000;
  localparam int unsigned CHAIN_ROUNDS = 300;
  localparam int unsigned RESET_ROUNDS = 20;
  localparam int unsigned CLEAR_ROUNDS = 2000;
  localparam int unsigned EDGE_CLASSES = 7;

  typedef logic [2*DATA_W-1:0] line_bits_t;

  typedef struct packed {
    atomic_result_t result;
    longint         cycle;
  } expect_t;

  logic           clk;
  logic           rst_n;
  longint         cycle;
  int unsigned    passed;
  string          phase;
  bit             release_reset;

  // Unit
  logic           valid;
  atomic_req_t    req;
  data_t          line;
  logic           line_err;
  data_t          drive_operand;
  logic           drive_operand_err;
  data_t          operand;
  logic           operand_err;
  logic           out_valid;
  atomic_result_t out_result;
  logic           use_store;

  // Store
  logic           alloc_valid;
  id_t            alloc_id;
  logic           alloc_beat;
  logic           rxdat_valid;
  dat_flit_t      rxdat;
  req_id_mask_t   expect_operand;
  logic           read_valid;
  id_t            read_id;
  data_t          read_data;
  logic           read_err;

  expect_t        expected          [$];

  ahn_atomic dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_valid      (valid),
      .i_req        (req),
      .i_line       (line),
      .i_line_err   (line_err),
      .i_operand    (operand),
      .i_operand_err(operand_err),
      .o_valid      (out_valid),
      .o_result     (out_result)
  );

  ahn_operand_store store (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_alloc_valid   (alloc_valid),
      .i_alloc_id      (alloc_id),
      .i_alloc_beat    (alloc_beat),
      .i_rxdat_valid   (rxdat_valid),
      .i_rxdat         (rxdat),
      .i_expect_operand(expect_operand),
      .i_read_valid    (read_valid),
      .i_read_id       (read_id),
      .o_read_data     (read_data),
      .o_read_err      (read_err)
  );

  assign operand = use_store ? read_data : drive_operand;
  assign operand_err = use_store ? read_err : drive_operand_err;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // ------------------------------------------------------------------
  // Operation generation
  // ------------------------------------------------------------------

  function automatic int random_opcode();
    int pick;
    pick = $urandom_range(0, 17);
    if (pick < 16) return 'h20 + pick;
    return (pick == 16) ? 'h30 : 'h31;
  endfunction

  function automatic int random_size(input int opcode);
    if (opcode == 'h31) return $urandom_range(1, 5);
    return $urandom_range(0, 3);
  endfunction

  function automatic logic [63:0] random_bits64();
    return {$urandom, $urandom};
  endfunction

  // Edge values of a target of the given byte count: zero, all ones, the
  // signed minimum and maximum, and one. Higher classes are random.
  function automatic logic [63:0] edge_value(input int edge_class, input int bytes);
    logic [63:0] ones;
    ones = (bytes == 8) ? '1 : ((64'd1 << (8 * bytes)) - 1);
    case (edge_class)
      0: return '0;
      1: return ones;
      2: return 64'd1 << (8 * bytes - 1);
      3: return (64'd1 << (8 * bytes - 1)) - 1;
      4: return 64'd1;
      default: return random_bits64() & ones;
    endcase
  endfunction

  function automatic line_bits_t random_line();
    line_bits_t bits;
    for (int word = 0; word < 2 * DATA_W / 32; word++) bits[word*32+:32] = $urandom;
    return bits;
  endfunction

  function automatic line_bits_t place(input line_bits_t bits, input int offset, input int bytes,
                                       input logic [127:0] value);
    for (int index = 0; index < bytes; index++) bits[(offset+index)*8+:8] = value[index*8+:8];
    return bits;
  endfunction

  // The tracker's decode of a request opcode
  function automatic atomic_req_t make_req(input int opcode, input int size, input int offset,
                                           input int id);
    atomic_req_t request;
    request.id = id_t'(id);
    request.kind = atomic_kind(req_op_e'(opcode));
    request.op = atomic_alu_op(req_op_e'(opcode));
    request.size = size_t'(size);
    request.offset = line_offset_t'(offset);
    return request;
  endfunction

  // Expected result of one operation, from the reference
  function automatic atomic_result_t reference(input int opcode, input int size, input int offset,
                                               input int id, input line_bits_t line_value,
                                               input line_bits_t operand_value, input bit bad_line,
                                               input bit bad_operand);
    line_bits_t data_line;
    line_bits_t old_line;
    logic [2*BE_W-1:0] write_mask;
    logic [2*BE_W-1:0] target_mask;
    atomic_result_t result;
    int beat;
    atomic_ref(opcode, size, offset, line_value, operand_value, bad_line, bad_operand, data_line,
               write_mask, old_line, target_mask);
    beat = offset / 32;
    if (target_mask[(1-beat)*BE_W+:BE_W] != '0 || data_line[(1-beat)*DATA_W+:DATA_W] !=
        line_value[(1-beat)*DATA_W+:DATA_W]) begin
      $fatal(1, "%s: reference touched the other beat (opcode %0h size %0d offset %0d)", phase,
             opcode, size, offset);
    end
    result.id = id_t'(id);
    result.beat = beat[0];
    result.data = data_line[beat*DATA_W+:DATA_W];
    result.write_be = write_mask[beat*BE_W+:BE_W];
    result.old_data = old_line[beat*DATA_W+:DATA_W];
    result.target_be = target_mask[beat*BE_W+:BE_W];
    return result;
  endfunction

  // ------------------------------------------------------------------
  // Unit driver and checker
  // ------------------------------------------------------------------

  // Inputs of one operation, set just after a negative edge. The latency
  // counts from the edge that samples them to the edge that samples the
  // result.
  task automatic set_op(input int opcode, input int size, input int offset, input int id,
                        input line_bits_t line_value, input line_bits_t operand_value,
                        input bit bad_line, input bit bad_operand);
    expect_t entry;
    if (release_reset) begin
      rst_n = 1'b1;
      release_reset = 1'b0;
    end
    valid = 1'b1;
    req = make_req(opcode, size, offset, id);
    line = line_value[(offset/32)*DATA_W+:DATA_W];
    line_err = bad_line;
    drive_operand = operand_value[(offset/32)*DATA_W+:DATA_W];
    drive_operand_err = bad_operand;
    entry.result =
        reference(opcode, size, offset, id, line_value, operand_value, bad_line, bad_operand);
    entry.cycle = cycle + longint'(ATOMIC_LATENCY);
    if (rst_n) expected.push_back(entry);
  endtask

  task automatic drive_op(input int opcode, input int size, input int offset, input int id,
                          input line_bits_t line_value, input line_bits_t operand_value,
                          input bit bad_line, input bit bad_operand);
    @(negedge clk);
    set_op(opcode, size, offset, id, line_value, operand_value, bad_line, bad_operand);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) begin
      @(negedge clk);
      valid = 1'b0;
      req = make_req('h20, 0, 0, 0);
      line = '0;
      drive_operand = '0;
    end
  endtask

  // One random operation. The line and operand hold edge values at the
  // target, and the operand bytes outside its window are random.
  task automatic random_op(input int target_class, input int operand_class, input int opcode,
                           input int size);
    int offset;
    int bytes;
    int target_bytes;
    line_bits_t line_value;
    line_bits_t operand_value;
    logic [127:0] target_value;
    logic [127:0] operand_value_low;
    logic [127:0] swap_value;
    bytes = 1 << size;
    target_bytes = (opcode == 'h31) ? bytes / 2 : bytes;
    offset = $urandom_range(0, 63) & ~(bytes - 1);
    target_value = {edge_value(5, 8), edge_value(5, 8)};
    target_value[63:0] = edge_value(target_class, (target_bytes > 8) ? 8 : target_bytes);
    operand_value_low = {edge_value(5, 8), edge_value(5, 8)};
    operand_value_low[63:0] = edge_value(operand_class, (target_bytes > 8) ? 8 : target_bytes);
    swap_value = {random_bits64(), random_bits64()};
    // Equal operands, and a compare that succeeds
    if (operand_class == EDGE_CLASSES - 1 || (opcode == 'h31 && $urandom_range(0, 1) == 0)) begin
      operand_value_low = target_value;
    end
    line_value = place(random_line(), offset, target_bytes, target_value);
    operand_value = place(random_line(), offset, target_bytes, operand_value_low);
    if (opcode == 'h31)
      operand_value = place(operand_value, offset + target_bytes, target_bytes, swap_value);
    drive_op(opcode, size, offset, $urandom_range(0, NUM_REQ_ID - 1), line_value, operand_value,
             $urandom_range(0, 99) < 4, $urandom_range(0, 99) < 4);
  endtask

  function automatic string show(input atomic_result_t result);
    return $sformatf(
        "id %0d beat %0d write_be %08h target_be %08h data %064h old %064h",
        result.id,
        result.beat,
        result.write_be,
        result.target_be,
        result.data,
        result.old_data
    );
  endfunction

  // Results in order, each exactly ATOMIC_LATENCY cycles after its inputs
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && out_valid) begin
      expect_t entry;
      if (expected.size() == 0) begin
        $fatal(1, "%s: unexpected result in cycle %0d: %s", phase, cycle, show(out_result));
      end
      entry = expected.pop_front();
      if (entry.cycle != cycle) begin
        $fatal(1, "%s: result in cycle %0d, expected in cycle %0d", phase, cycle, entry.cycle);
      end
      if (out_result != entry.result) begin
        $fatal(1, "%s: result mismatch in cycle %0d\n  seen     %s\n  expected %s", phase, cycle,
               show(out_result), show(entry.result));
      end
      passed++;
    end
    if (rst_n && expected.size() != 0 && expected[0].cycle < cycle) begin
      $fatal(1, "%s: result due in cycle %0d missing", phase, expected[0].cycle);
    end
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "%s: watchdog after %0d cycles", phase, cycle);
  end

  task automatic drain();
    idle(ATOMIC_LATENCY + 2);
    if (expected.size() != 0) $fatal(1, "%s: %0d results missing", phase, expected.size());
  endtask

  // ------------------------------------------------------------------
  // Unit phases
  // ------------------------------------------------------------------

  // Every opcode and legal size with every pair of edge classes, back to back
  task automatic edge_sweep();
    int checked;
    phase   = "edge_sweep";
    checked = passed;
    for (int opcode = 'h20; opcode <= 'h31; opcode++) begin
      for (int size = (opcode == 'h31) ? 1 : 0; size <= ((opcode == 'h31) ? 5 : 3); size++) begin
        for (int target_class = 0; target_class < EDGE_CLASSES; target_class++) begin
          for (int operand_class = 0; operand_class < EDGE_CLASSES; operand_class++) begin
            random_op(target_class, operand_class, opcode, size);
          end
        end
      end
    end
    drain();
    $display("tb_atomic: %s checked %0d results", phase, passed - checked);
  endtask

  // Random operations in bursts of back-to-back cycles
  task automatic random_stream();
    int checked;
    phase   = "random_stream";
    checked = passed;
    for (int index = 0; index < RANDOM_OPS; index++) begin
      int opcode;
      opcode = random_opcode();
      random_op($urandom_range(0, EDGE_CLASSES - 1), $urandom_range(0, EDGE_CLASSES - 1), opcode,
                random_size(opcode));
      if ($urandom_range(0, 99) < 3) idle($urandom_range(1, 4));
    end
    drain();
    $display("tb_atomic: %s checked %0d results", phase, passed - checked);
  endtask

  // Reset in the middle of a burst, with operations offered during reset and
  // one in the first cycle after it
  task automatic reset_in_traffic();
    int checked;
    phase   = "reset_in_traffic";
    checked = passed;
    for (int round = 0; round < RESET_ROUNDS; round++) begin
      int opcode;
      repeat ($urandom_range(
          1, 6
      )) begin
        opcode = random_opcode();
        random_op(5, 5, opcode, random_size(opcode));
      end
      @(negedge clk);
      rst_n = 1'b0;
      expected.delete();
      repeat ($urandom_range(
          1, 4
      )) begin
        opcode = random_opcode();
        random_op(5, 5, opcode, random_size(opcode));
      end
      release_reset = 1'b1;
      repeat ($urandom_range(
          1, 5
      )) begin
        opcode = random_opcode();
        random_op(5, 5, opcode, random_size(opcode));
      end
      drain();
    end
    $display("tb_atomic: %s checked %0d results", phase, passed - checked);
  endtask

  // ------------------------------------------------------------------
  // Operand store model and checker
  // ------------------------------------------------------------------

  logic  [7:0] model_row          [NUM_REQ_ID] [BE_W];
  bit          model_known        [NUM_REQ_ID];
  bit          model_err          [NUM_REQ_ID];
  bit          model_window       [NUM_REQ_ID];
  bit          read_pending;
  id_t         read_pending_id;
  bit          read_pending_known;
  data_t       read_expected;
  bit          read_expected_err;
  int          last_accepted;
  bit          store_check_on;

  function automatic bit store_takes(input logic flit_valid, input dat_flit_t flit,
                                     input req_id_mask_t mask);
    return flit_valid && flit.opcode == DAT_NON_COPY_BACK_WR_DATA &&
        flit.txn_id < TXN_W'(NUM_REQ_ID) && mask[flit.txn_id[ID_W-1:0]];
  endfunction

  // Model order within one edge: the allocation clears, the read is sampled,
  // then the beat on RXDAT is applied for later reads. Only the beat of the
  // ID's operand window is kept, and a byte with BE clear is kept as zero.
  // The window's DataID comes with the allocation, in reset too.
  always @(posedge clk) begin
    if (alloc_valid) model_window[alloc_id] = alloc_beat;
    if (!rst_n) begin
      read_pending <= 1'b0;
      last_accepted = -1;
      for (int id = 0; id < NUM_REQ_ID; id++) model_err[id] = 1'b0;
    end else begin
      if (read_pending && store_check_on) begin
        if (read_err !== read_expected_err) begin
          $fatal(1, "%s: ID %0d error flag %0d, expected %0d", phase, read_pending_id, read_err,
                 read_expected_err);
        end
        if (read_pending_known && read_data !== read_expected) begin
          $fatal(1, "%s: ID %0d row\n  seen     %064h\n  expected %064h", phase, read_pending_id,
                 read_data, read_expected);
        end
        passed++;
      end
      if (alloc_valid) model_err[alloc_id] = 1'b0;
      read_pending <= read_valid;
      if (read_valid) begin
        read_pending_id <= read_id;
        read_pending_known <= model_known[read_id];
        read_expected_err <= model_err[read_id];
        for (int index = 0; index < BE_W; index++)
        read_expected[index*8+:8] <= model_row[read_id][index];
      end
      last_accepted = -1;
      if (store_takes(rxdat_valid, rxdat, expect_operand)) begin
        int id;
        id = int'(rxdat.txn_id);
        last_accepted = id;
        if (rxdat.data_id[0] == model_window[id]) begin
          model_known[id] = 1'b1;
          for (int index = 0; index < BE_W; index++) begin
            model_row[id][index] = rxdat.be[index] ? rxdat.data[index*8+:8] : 8'h00;
          end
        end
        if (rxdat.resp_err inside {RESPERR_DERR, RESPERR_NDERR}) model_err[id] = 1'b1;
      end
    end
  end

  function automatic be_t window_be(input int size, input int offset);
    be_t mask;
    mask = '0;
    for (int index = 0; index < (1 << size); index++) mask[(offset+index)%BE_W] = 1'b1;
    return mask;
  endfunction

  function automatic dat_flit_t random_flit();
    dat_flit_t flit;
    int pick;
    int size;
    flit = '0;
    pick = $urandom_range(0, 99);
    flit.opcode = (pick < 80) ? DAT_NON_COPY_BACK_WR_DATA :
        (pick < 90) ? DAT_COPY_BACK_WR_DATA : DAT_COMP_DATA;
    pick = $urandom_range(0, 99);
    flit.txn_id = (pick < 94) ? txn_t'($urandom_range(0, NUM_REQ_ID - 1)) : (pick < 97) ?
        txn_t'($urandom_range(NUM_REQ_ID, 4095)) : SINK_DBID;
    flit.src_id = node_t'($urandom);
    flit.data_id = dataid_t'($urandom_range(0, 1));
    size = $urandom_range(0, 5);
    flit.be = ($urandom_range(0, 3) == 0) ? '0 :
        window_be(size, ($urandom_range(0, 31) & ~((1 << size) - 1)));
    pick = $urandom_range(0, 99);
    flit.resp_err = (pick < 95) ? RESPERR_OK : (pick < 97) ? RESPERR_DERR :
        (pick < 99) ? RESPERR_NDERR : RESPERR_EXOK;
    for (int word = 0; word < DATA_W / 32; word++) flit.data[word*32+:32] = $urandom;
    return flit;
  endfunction

  // Random beats, allocations and reads, a read often on the ID just written.
  // Short resets hit the traffic, each followed by a read in its first cycle.
  task automatic store_random();
    int   checked;
    int   reset_left;
    logic was_in_reset;
    phase = "store_random";
    checked = passed;
    store_check_on = 1'b1;
    reset_left = 0;

    // Every ID is allocated before a beat can be taken on it, as in the home
    for (int id = 0; id < NUM_REQ_ID; id++) begin
      @(negedge clk);
      alloc_valid = 1'b1;
      alloc_id = id_t'(id);
      alloc_beat = 1'($urandom_range(0, 1));
    end

    for (int index = 0; index < STORE_CYCLES; index++) begin
      @(negedge clk);
      was_in_reset = !rst_n;
      if (index % STORE_RESET_PERIOD == STORE_RESET_PERIOD / 2) reset_left = $urandom_range(1, 3);
      rst_n = (reset_left == 0);
      if (reset_left > 0) reset_left--;
      rxdat_valid = ($urandom_range(0, 99) < 70);
      rxdat = random_flit();
      if ($urandom_range(0, 99) < 5) begin
        expect_operand[$urandom_range(0, NUM_REQ_ID-1)] = 1'($urandom_range(0, 1));
      end
      alloc_id = id_t'($urandom_range(0, NUM_REQ_ID - 1));
      alloc_valid = ($urandom_range(0, 99) < 5) && (int'(alloc_id) != last_accepted);
      alloc_beat = 1'($urandom_range(0, 1));
      read_valid = (was_in_reset && rst_n) || ($urandom_range(0, 99) < 70);
      read_id = (last_accepted >= 0 && $urandom_range(0, 1) == 0) ? id_t'(last_accepted) :
          id_t'($urandom_range(0, NUM_REQ_ID - 1));
    end
    @(negedge clk);
    rxdat_valid = 1'b0;
    alloc_valid = 1'b0;
    read_valid  = 1'b0;
    @(negedge clk);
    store_check_on = 1'b0;
    $display("tb_atomic: %s checked %0d reads", phase, passed - checked);
  endtask

  // ------------------------------------------------------------------
  // Store feeding the unit
  // ------------------------------------------------------------------

  // Allocation of an ID, then its two operand beats, with the given BE on the
  // window beat and a data error on beat 1 when asked
  task automatic send_operand(input int id, input int window, input line_bits_t transfer,
                              input be_t beat_be, input bit bad);
    @(negedge clk);
    alloc_valid = 1'b1;
    alloc_id = id_t'(id);
    alloc_beat = 1'(window);
    expect_operand[id] = 1'b1;
    rxdat_valid = 1'b0;
    for (int beat = 0; beat < BEATS; beat++) begin
      @(negedge clk);
      alloc_valid = 1'b0;
      rxdat_valid = 1'b1;
      rxdat = '0;
      rxdat.opcode = DAT_NON_COPY_BACK_WR_DATA;
      rxdat.txn_id = txn_t'(id);
      rxdat.data_id = dataid_t'(beat);
      rxdat.data = transfer[beat*DATA_W+:DATA_W];
      rxdat.be = (beat == window) ? beat_be : '0;
      rxdat.resp_err = (bad && beat == 1) ? RESPERR_DERR : RESPERR_OK;
    end
  endtask

  // A batch of operands arrives as two beats each, then the operations run
  // back to back: store read with the ID, operation and line one cycle later.
  task automatic store_to_unit();
    int checked;
    int batch;
    int opcode_of[NUM_REQ_ID];
    int size_of[NUM_REQ_ID];
    int offset_of[NUM_REQ_ID];
    bit bad_of[NUM_REQ_ID];
    line_bits_t transfer_of[NUM_REQ_ID];
    phase = "store_to_unit";
    checked = passed;
    expect_operand = '1;
    for (int round = 0; round < CHAIN_ROUNDS; round++) begin
      batch = $urandom_range(1, NUM_REQ_ID);
      for (int id = 0; id < batch; id++) begin
        int bytes;
        opcode_of[id] = random_opcode();
        size_of[id] = random_size(opcode_of[id]);
        bytes = 1 << size_of[id];
        offset_of[id] = $urandom_range(0, 63) & ~(bytes - 1);
        bad_of[id] = ($urandom_range(0, 99) < 5);
        transfer_of[id] = random_line();
        send_operand(id, offset_of[id] / 32, transfer_of[id],
                     window_be(size_of[id], offset_of[id] % 32), bad_of[id]);
      end
      @(negedge clk);
      rxdat_valid = 1'b0;

      // Operations. The reference gets only the operand window of the
      // transfer, as the store keeps it.
      use_store   = 1'b1;
      for (int step = 0; step <= batch; step++) begin
        @(negedge clk);
        read_valid = (step < batch);
        read_id = id_t'(step % NUM_REQ_ID);
        if (step == 0) begin
          valid = 1'b0;
        end else begin
          line_bits_t masked;
          int previous;
          previous = step - 1;
          masked   = '0;
          for (int index = 0; index < (1 << size_of[previous]); index++) begin
            masked[(offset_of[previous]+index)*8+:8] =
                transfer_of[previous][(offset_of[previous]+index)*8+:8];
          end
          set_op(opcode_of[previous], size_of[previous], offset_of[previous], previous,
                 random_line(), masked, 1'b0, bad_of[previous]);
        end
      end
      @(negedge clk);
      read_valid = 1'b0;
      valid = 1'b0;
      use_store = 1'b0;
      drain();
    end
    expect_operand = '0;
    $display("tb_atomic: %s checked %0d results", phase, passed - checked);
  endtask

  // ------------------------------------------------------------------
  // Operand bytes with BE clear
  // ------------------------------------------------------------------

  // One atomic through the store on its own: allocation, the two operand
  // beats with the given BE on the window beat, then the store read and the
  // operation. The reference sees the window bytes whose BE is set and zero
  // in every other byte.
  task automatic store_one(input int opcode, input int size, input int offset, input int id,
                           input line_bits_t transfer, input be_t beat_be,
                           input line_bits_t line_value);
    line_bits_t masked;
    int window;
    window = offset / 32;
    masked = '0;
    for (int index = 0; index < BE_W; index++) begin
      if (beat_be[index]) begin
        masked[(window*BE_W+index)*8+:8] = transfer[(window*BE_W+index)*8+:8];
      end
    end

    send_operand(id, window, transfer, beat_be, 1'b0);
    @(negedge clk);
    rxdat_valid = 1'b0;
    expect_operand[id] = 1'b0;
    use_store = 1'b1;
    read_valid = 1'b1;
    read_id = id_t'(id);
    @(negedge clk);
    read_valid = 1'b0;
    set_op(opcode, size, offset, id, line_value, masked, 1'b0, 1'b0);
    @(negedge clk);
    valid = 1'b0;
    use_store = 1'b0;
    drain();
  endtask

  // A window beat with every BE clear must not leave the previous operand of
  // its ID in the row. Each round runs an operation with a full operand and
  // then one on the same ID whose window has all, some or none of its BE.
  task automatic store_clear_be();
    int checked;
    line_bits_t transfer;
    line_bits_t target_line;
    phase = "store_clear_be";
    checked = passed;

    // AtomicStore SET of 0x55 at 0x20, then EOR of byte 0x23 with BE clear
    transfer = '0;
    for (int index = 0; index < 8; index++) transfer[(32+index)*8+:8] = 8'h55;
    store_one('h23, 3, 'h20, 0, transfer, be_t'(8'hff), random_line());
    transfer = '0;
    transfer[('h23)*8+:8] = 8'hff;
    store_one('h22, 0, 'h23, 0, transfer, '0, random_line());

    // AtomicCompare that swaps in 0xa5a5a5a5 over a zero target, then one
    // with BE clear, which compares zero and swaps in zero
    target_line = random_line();
    target_line['h18*8+:32] = '0;
    transfer = '0;
    transfer['h1c*8+:32] = 32'ha5a5_a5a5;
    store_one('h31, 3, 'h18, 5, transfer, be_t'(32'hff00_0000), target_line);
    transfer = random_line();
    store_one('h31, 3, 'h18, 5, transfer, '0, target_line);

    // Random pairs on one ID
    for (int round = 0; round < CLEAR_ROUNDS; round++) begin
      int id;
      int opcode;
      int size;
      int offset;
      be_t sent_be;
      id = $urandom_range(0, NUM_REQ_ID - 1);
      opcode = random_opcode();
      size = random_size(opcode);
      offset = $urandom_range(0, 63) & ~((1 << size) - 1);
      store_one(opcode, size, offset, id, random_line(), window_be(size, offset % 32),
                random_line());
      opcode = random_opcode();
      size = random_size(opcode);
      offset = $urandom_range(0, 63) & ~((1 << size) - 1);
      sent_be = ($urandom_range(0, 1) == 0) ? '0 : window_be(size, offset % 32) & be_t'($urandom);
      store_one(opcode, size, offset, id, random_line(), sent_be, random_line());
    end
    $display("tb_atomic: %s checked %0d results", phase, passed - checked);
  endtask

  // ------------------------------------------------------------------
  // Sequence
  // ------------------------------------------------------------------

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    passed = 0;
    cycle = 0;
    phase = "reset";
    rst_n = 1'b0;
    valid = 1'b0;
    req = make_req('h20, 0, 0, 0);
    line = '0;
    line_err = 1'b0;
    drive_operand = '0;
    drive_operand_err = 1'b0;
    use_store = 1'b0;
    alloc_valid = 1'b0;
    alloc_id = '0;
    rxdat_valid = 1'b0;
    rxdat = '0;
    expect_operand = '0;
    alloc_beat = 1'b0;
    read_valid = 1'b0;
    read_id = '0;
    store_check_on = 1'b0;
    release_reset = 1'b0;
    for (int id = 0; id < NUM_REQ_ID; id++) model_known[id] = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    edge_sweep();
    random_stream();
    reset_in_traffic();
    store_random();
    store_to_unit();
    store_clear_be();

    $display("tb_atomic: %0d passed, 0 failed", passed);
    $finish;
  end

endmodule

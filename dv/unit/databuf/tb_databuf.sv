// Data buffer unit testbench
//
// The model keeps every line byte by byte with the ranks that have written
// each byte, and applies the ranking rule as each beat is driven. A send
// snapshots its line when it is accepted, and the TXDAT beats must come out
// in acceptance order with the snapshot's bytes. A line with a send pending is
// never written or cleared, and a send is raised at least one cycle after the
// last beat to its line. Stray write data, WriteDataCancel and snoop data are
// logged by the tracker and the snoop engine, so the buffer must log only the
// other beats. Write data is taken only with the opcode of the line's request,
// and memory data only from the subordinate node.
// The atomic path sits on the bank ports as in the top level. Its results are
// checked against the C reference of the atomic unit testbench.
module tb_databuf;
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

  localparam longint WATCHDOG_CYCLES = 2000000;
  localparam int unsigned DRAIN_LIMIT = 2000;
  localparam int unsigned RANDOM_CYCLES = 40000;
  localparam int unsigned STREAM_SENDS = 60;
  localparam int unsigned ATOMIC_LINES = 24;
  localparam int unsigned ATOMIC_ROUNDS = 40;
  localparam int unsigned ATOMIC_DONE_LIMIT = 400;

  typedef logic [2*DATA_W-1:0] line_bits_t;

  typedef struct packed {
    dat_flit_t flit;
    line_mask_t care_line;
    id_t id;
    logic [1:0] client;
  } expect_beat_t;

  typedef struct packed {
    node_t src_id;
    txn_t  txn_id;
  } expect_err_t;

  typedef enum int {
    RANK_NONE,
    RANK_REQ,
    RANK_SNP,
    RANK_MEM
  } rank_e;

  logic       clk;
  logic       rst_n;
  node_t      home_nid;
  node_t      sn_nid;
  logic       alloc_valid;
  alloc_t     alloc;
  logic       binv_clear_valid;
  id_t        binv_clear_id;
  logic       rxdat_valid;
  dat_flit_t  rxdat;
  id_mask_t   expect_req;
  id_mask_t   expect_snp;
  id_mask_t   expect_mem;
  logic       snp_beat_counted;
  logic       send_valid       [DB_CLIENTS];
  dat_send_t  send             [DB_CLIENTS];
  logic       send_ready       [DB_CLIENTS];
  logic       sent_valid;
  dat_sent_t  sent;
  logic       dat_valid;
  dat_flit_t  dat;
  logic       dat_ready;
  err_event_t err;
  logic       w_valid;

  // Atomic path
  req_id_mask_t  expect_operand;
  logic          atomic_valid;
  atomic_issue_t atomic_issue;
  logic          atomic_ready;
  logic          atomic_done_valid;
  atomic_done_t  atomic_done;
  logic          alu_read_valid;
  id_t           alu_read_id;
  logic          alu_read_beat;
  logic          alu_read_grant;
  data_t         alu_read_data;
  logic          alu_write_valid;
  id_t           alu_write_id;
  logic          alu_write_beat;
  data_t         alu_write_data;
  logic          alu_write_grant;
  id_t           old_id;
  logic          old_read;
  logic          old_beat;
  be_t           old_be;
  data_t         old_data;

  ahn_databuf dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_home_nid        (home_nid),
      .i_sn_nid          (sn_nid),
      .i_alloc_valid     (alloc_valid),
      .i_alloc           (alloc),
      .i_binv_clear_valid(binv_clear_valid),
      .i_binv_clear_id   (binv_clear_id),
      .i_rxdat_valid     (rxdat_valid),
      .i_rxdat           (rxdat),
      .i_expect_req_data (expect_req),
      .i_expect_snp_data (expect_snp),
      .i_snp_beat_counted(snp_beat_counted),
      .i_expect_mem_data (expect_mem),
      .i_mem_valid       (1'b0),
      .i_mem_id          ('0),
      .i_mem_beat        (1'b0),
      .i_mem_data        ('0),
      .o_mem_ready       (),
      .i_send_valid      (send_valid),
      .i_send            (send),
      .o_send_ready      (send_ready),
      .o_sent_valid      (sent_valid),
      .o_sent            (sent),
      .o_dat_valid       (dat_valid),
      .o_dat             (dat),
      .i_dat_ready       (dat_ready),
      .o_w_valid         (w_valid),
      .o_w_data          (),
      .o_w_strb          (),
      .o_w_last          (),
      .i_w_ready         (1'b0),
      .i_alu_read_valid  (alu_read_valid),
      .i_alu_read_id     (alu_read_id),
      .i_alu_read_beat   (alu_read_beat),
      .o_alu_read_grant  (alu_read_grant),
      .o_alu_read_data   (alu_read_data),
      .i_alu_write_valid (alu_write_valid),
      .i_alu_write_id    (alu_write_id),
      .i_alu_write_beat  (alu_write_beat),
      .i_alu_write_data  (alu_write_data),
      .o_alu_write_grant (alu_write_grant),
      .o_old_id          (old_id),
      .o_old_read        (old_read),
      .i_old_beat        (old_beat),
      .i_old_be          (old_be),
      .i_old_data        (old_data),
      .o_err             (err)
  );

  // The MESH build sends nothing to AXI W
  a_w_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !w_valid);

  ahn_atomic_path path (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_alloc_valid   (alloc_valid),
      .i_alloc         (alloc),
      .i_rxdat_valid   (rxdat_valid),
      .i_rxdat         (rxdat),
      .i_expect_operand(expect_operand),
      .i_issue_valid   (atomic_valid),
      .i_issue         (atomic_issue),
      .o_issue_ready   (atomic_ready),
      .o_read_valid    (alu_read_valid),
      .o_read_id       (alu_read_id),
      .o_read_beat     (alu_read_beat),
      .i_read_grant    (alu_read_grant),
      .i_read_data     (alu_read_data),
      .o_write_valid   (alu_write_valid),
      .o_write_id      (alu_write_id),
      .o_write_beat    (alu_write_beat),
      .o_write_data    (alu_write_data),
      .i_write_grant   (alu_write_grant),
      .o_done_valid    (atomic_done_valid),
      .o_done          (atomic_done),
      .i_send_id       (old_id),
      .o_send_beat     (old_beat),
      .o_send_be       (old_be),
      .i_old_read      (old_read),
      .o_old_data      (old_data)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Model
  byte unsigned model_value      [    NUM_ID] [LINE_BYTES];
  bit           model_req        [    NUM_ID] [LINE_BYTES];
  bit           model_snp        [    NUM_ID] [LINE_BYTES];
  bit           model_mem        [    NUM_ID] [LINE_BYTES];
  int           lock_count       [    NUM_ID];
  longint       last_write       [    NUM_ID];
  id_mask_t     model_expect_req;
  id_mask_t     model_expect_snp;
  id_mask_t     model_expect_mem;
  bit           model_req_seen   [    NUM_ID] [BEATS];
  bit           model_copyback   [    NUM_ID];
  bit           model_mem_seen   [    NUM_ID] [BEATS];

  // Stimulus and expectations
  dat_flit_t    beat_queue       [         $];
  bit           counted_queue    [         $];
  int           alloc_queue      [         $];
  dat_send_t    client_queue     [DB_CLIENTS] [         $];
  expect_beat_t expect_dat       [         $];
  expect_err_t  expect_err       [         $];
  dat_sent_t    expect_sent      [         $];
  longint       sent_due         [         $];
  longint       dat_cycles       [         $];

  // Atomic model: each atomic line's decoded request, the value its CompData
  // must return, and the operations waiting to be issued or to finish
  alloc_t        alloc_template   [NUM_ID];
  req_id_mask_t  model_expect_operand;
  byte unsigned  atomic_old       [NUM_ID] [LINE_BYTES];
  bit            atomic_target    [NUM_ID] [LINE_BYTES];
  line_bits_t    atomic_after     [NUM_ID];
  atomic_issue_t atomic_queue     [$];
  atomic_done_t  expect_done      [$];
  int unsigned   atomic_done_seen;
  int unsigned   alu_write_waits;

  always @(posedge clk) begin
    if (rst_n && alu_write_valid && !alu_write_grant) alu_write_waits++;
  end

  longint       cycle;
  int unsigned  passed;
  string        phase;

  // Random traffic knobs, in percent
  bit           random_on;
  bit           paired_beats;
  bit           next_beat;
  int unsigned  rx_percent;
  int unsigned  send_percent;
  int unsigned  ready_percent;
  int unsigned  clear_percent;
  int unsigned  flip_percent;
  int unsigned  odd_percent;
  int unsigned  stray_percent;
  bit           counted_next;

  function automatic rank_e rank_of(input dat_op_e opcode);
    case (opcode)
      DAT_COPY_BACK_WR_DATA, DAT_NON_COPY_BACK_WR_DATA: return RANK_REQ;
      DAT_SNP_RESP_DATA, DAT_SNP_RESP_DATA_PTL, DAT_SNP_RESP_DATA_FWDED: return RANK_SNP;
      DAT_COMP_DATA: return RANK_MEM;
      default: return RANK_NONE;
    endcase
  endfunction

  function automatic logic [31:0] random32();
    return $urandom();
  endfunction

  function automatic data_t random_data();
    data_t value;
    for (int word = 0; word < DATA_W / 32; word++) begin
      value[word*32+:32] = random32();
    end
    return value;
  endfunction

  function automatic be_t random_be();
    int unsigned first;
    int unsigned last;
    be_t value;
    case ($urandom_range(
        0, 5
    ))
      0: value = '1;
      1: value = '0;
      2, 3: value = random32();
      default: begin
        first = $urandom_range(0, BE_W - 1);
        last  = $urandom_range(first, BE_W - 1);
        value = '0;
        for (int unsigned index = first; index <= last; index++) value[index] = 1'b1;
      end
    endcase
    return value;
  endfunction

  // Ranking rule: requester bytes always land, snooped bytes land where the
  // requester has not written, memory bytes where neither has.
  task automatic model_write(input dat_flit_t flit);
    rank_e rank;
    int line;
    int base;
    rank = rank_of(flit.opcode);
    line = int'(flit.txn_id);
    base = int'(flit.data_id[0]) * BE_W;
    for (int index = 0; index < BE_W; index++) begin
      if (flit.be[index]) begin
        case (rank)
          RANK_REQ: begin
            model_value[line][base+index] = flit.data[index*8+:8];
            model_req[line][base+index]   = 1'b1;
          end
          RANK_SNP: begin
            if (!model_req[line][base+index]) model_value[line][base+index] = flit.data[index*8+:8];
            model_snp[line][base+index] = 1'b1;
          end
          RANK_MEM: begin
            if (!model_req[line][base+index] && !model_snp[line][base+index]) begin
              model_value[line][base+index] = flit.data[index*8+:8];
            end
            model_mem[line][base+index] = 1'b1;
          end
          default: ;
        endcase
      end
    end
  endtask

  task automatic model_clear(input int line);
    for (int index = 0; index < LINE_BYTES; index++) begin
      model_req[line][index] = 1'b0;
      model_snp[line][index] = 1'b0;
      model_mem[line][index] = 1'b0;
    end
    for (int beat = 0; beat < BEATS; beat++) begin
      model_req_seen[line][beat] = 1'b0;
      model_mem_seen[line][beat] = 1'b0;
    end
  endtask

  // Every line is allocated to requester 0x40 + line, so write data from
  // any other node is from the wrong source.
  function automatic node_t requester_of(input int line);
    return node_t'(32'h40 + line);
  endfunction

  // Copybacks send CopyBackWrData, and every other write NonCopyBackWrData
  function automatic bit copyback_request(input req_op_e opcode);
    return opcode inside {REQ_WRITE_CLEAN_FULL, REQ_WRITE_BACK_PTL, REQ_WRITE_BACK_FULL};
  endfunction

  function automatic req_op_e random_write_opcode();
    req_op_e opcodes[6];
    opcodes = '{
        REQ_WRITE_BACK_FULL,
        REQ_WRITE_BACK_PTL,
        REQ_WRITE_CLEAN_FULL,
        REQ_WRITE_NO_SNP_FULL,
        REQ_WRITE_UNIQUE_PTL,
        REQ_WRITE_UNIQUE_FULL
    };
    return opcodes[$urandom_range(0, 5)];
  endfunction

  // Beats whose drops another unit logs
  function automatic bit logged_elsewhere(input dat_flit_t flit);
    return flit.opcode inside {DAT_COPY_BACK_WR_DATA, DAT_NON_COPY_BACK_WR_DATA,
                               DAT_WRITE_DATA_CANCEL} ||
        rank_of(flit.opcode) == RANK_SNP;
  endfunction

  // A beat is merged only with DataID 0 or 1. Write data must come from the
  // line's requester with the opcode of its request, memory data from the
  // subordinate, and write data and memory data must not repeat a beat while
  // the line expects that source.
  function automatic bit expected_now(input dat_flit_t flit);
    int line;
    int beat;
    if (flit.txn_id >= TXN_W'(NUM_ID) || flit.data_id[1]) return 1'b0;
    line = int'(flit.txn_id);
    beat = int'(flit.data_id[0]);
    case (rank_of(
        flit.opcode
    ))
      RANK_REQ:
      return model_expect_req[line] && flit.src_id == requester_of(line) &&
          (flit.opcode == DAT_COPY_BACK_WR_DATA) == model_copyback[line] &&
          !model_req_seen[line][beat];
      RANK_SNP: return model_expect_snp[line];
      RANK_MEM:
      return model_expect_mem[line] && flit.src_id == sn_nid && !model_mem_seen[line][beat];
      default: return 1'b0;
    endcase
  endfunction

  // Byte enable of one line byte under a send's mask selector
  function automatic bit model_be(input int line, input dat_be_e be_sel, input int position);
    case (be_sel)
      DAT_BE_WRITTEN:
      return model_req[line][position] || model_snp[line][position] || model_mem[line][position];
      DAT_BE_NO_MEMORY: return model_req[line][position] || model_snp[line][position];
      default: return 1'b1;
    endcase
  endfunction

  // Expected TXDAT beats of an accepted send, from the model as it is now
  task automatic expect_send(input dat_send_t request, input int client);
    expect_beat_t beat;
    int line;
    line = int'(request.id);
    for (int index = 0; index < BEATS; index++) begin
      beat = '0;
      beat.id = request.id;
      beat.client = 2'(client);
      beat.flit.qos = request.qos;
      beat.flit.tgt_id = request.tgt_id;
      beat.flit.src_id = home_nid;
      beat.flit.txn_id = request.txn_id;
      beat.flit.home_nid = home_nid;
      beat.flit.opcode = request.opcode;
      beat.flit.resp_err = request.resp_err;
      beat.flit.resp = request.resp;
      beat.flit.fwd_state = RESP_I;
      beat.flit.dbid = request.dbid;
      beat.flit.data_id = dataid_t'(index);
      for (int byte_index = 0; byte_index < BE_W; byte_index++) begin
        int position;
        bit valid;
        position = index * BE_W + byte_index;
        valid = model_req[line][position] || model_snp[line][position] || model_mem[line][position];
        beat.flit.be[byte_index] = model_be(line, request.be_sel, position);
        beat.flit.data[byte_index*8+:8] = request.zero_data ? 8'h00 : model_value[line][position];
        beat.care_line[position] = request.zero_data ? 1'b1 : valid;
        if (request.be_sel == DAT_BE_ATOMIC) begin
          beat.flit.be[byte_index] = atomic_target[line][position];
          beat.flit.data[byte_index*8+:8] = atomic_old[line][position];
          beat.care_line[position] = 1'b1;
        end
      end
      expect_dat.push_back(beat);
    end
  endtask

  // ------------------------------------------------------------------
  // Checks on the outputs, once per cycle
  // ------------------------------------------------------------------

  task automatic check_outputs();
    expect_beat_t want;
    expect_err_t want_err;
    dat_sent_t want_sent;
    int accepted;

    if (err.valid) begin
      if (expect_err.size() == 0) begin
        $fatal(1, "%s: unexpected o_err code %0d txn %03h src %02h", phase, err.code, err.txn_id,
               err.src_id);
      end
      want_err = expect_err.pop_front();
      if (err.code != ERR_UNEXPECTED_DAT || err.txn_id != want_err.txn_id ||
          err.src_id != want_err.src_id) begin
        $fatal(1, "%s: o_err expected txn %03h src %02h, seen code %0d txn %03h src %02h", phase,
               want_err.txn_id, want_err.src_id, err.code, err.txn_id, err.src_id);
      end
      passed++;
    end

    if (sent_due.size() != 0 && sent_due[0] == cycle) begin
      want_sent = expect_sent.pop_front();
      void'(sent_due.pop_front());
      if (!sent_valid || sent != want_sent) begin
        $fatal(1, "%s: o_sent expected id %0d client %0d, seen valid %0b id %0d client %0d", phase,
               want_sent.id, want_sent.client, sent_valid, sent.id, sent.client);
      end
      passed++;
    end else if (sent_valid) begin
      $fatal(1, "%s: o_sent pulsed with no send finishing (id %0d)", phase, sent.id);
    end

    if (dat_valid && dat_ready) begin
      if (expect_dat.size() == 0) begin
        $fatal(1, "%s: TXDAT beat with no send outstanding (txn %03h)", phase, dat.txn_id);
      end
      want = expect_dat.pop_front();
      begin
        dat_flit_t seen_header;
        dat_flit_t want_header;
        seen_header = dat;
        want_header = want.flit;
        seen_header.data = '0;
        want_header.data = '0;
        if (seen_header != want_header) begin
          $fatal(1, "%s: TXDAT header of line %0d beat %0d expected %h, seen %h", phase, want.id,
                 want.flit.data_id, want_header, seen_header);
        end
      end
      for (int byte_index = 0; byte_index < BE_W; byte_index++) begin
        if (want.care_line[int'(want.flit.data_id[0])*BE_W+byte_index] &&
            dat.data[byte_index*8+:8] != want.flit.data[byte_index*8+:8]) begin
          $fatal(1, "%s: TXDAT line %0d beat %0d byte %0d expected %02h, seen %02h", phase,
                 want.id, want.flit.data_id, byte_index, want.flit.data[byte_index*8+:8],
                 dat.data[byte_index*8+:8]);
        end
      end
      passed++;
      dat_cycles.push_back(cycle);
      if (want.flit.data_id == 2'd1) begin
        want_sent.id = want.id;
        want_sent.client = want.client;
        expect_sent.push_back(want_sent);
        sent_due.push_back(cycle + 1);
        lock_count[int'(want.id)]--;
      end
    end

    // Atomic results
    if (atomic_done_valid) begin
      atomic_done_t want_done;
      if (expect_done.size() == 0) begin
        $fatal(1, "%s: atomic done for id %0d with none outstanding", phase, atomic_done.id);
      end
      want_done = expect_done.pop_front();
      if (atomic_done != want_done) begin
        $fatal(1, "%s: atomic done expected id %0d error %0b, seen id %0d error %0b", phase,
               want_done.id, want_done.error, atomic_done.id, atomic_done.error);
      end
      for (int position = 0; position < LINE_BYTES; position++) begin
        model_value[int'(atomic_done.id)][position] =
            atomic_after[int'(atomic_done.id)][position*8+:8];
      end
      atomic_done_seen++;
      passed++;
    end

    // Send handshakes
    accepted = 0;
    for (int client = 0; client < DB_CLIENTS; client++) begin
      if (send_valid[client] && send_ready[client]) begin
        accepted++;
        expect_send(send[client], client);
      end else if (send_ready[client]) begin
        $fatal(1, "%s: o_send_ready[%0d] without a valid send", phase, client);
      end
    end
    if (accepted > 1) begin
      $fatal(1, "%s: %0d sends accepted in one cycle", phase, accepted);
    end
  endtask

  // ------------------------------------------------------------------
  // Stimulus, once per cycle, driven with nonblocking assignments
  // ------------------------------------------------------------------

  function automatic int pick_free_line(input bit for_write);
    int line;
    for (int attempt = 0; attempt < 64; attempt++) begin
      line = $urandom_range(0, NUM_ID - 1);
      if (lock_count[line] == 0 && (for_write || last_write[line] < cycle)) return line;
    end
    return -1;
  endfunction

  // A queued send waits until its line has no beat waiting or driven this cycle
  function automatic bit line_busy(input int line);
    if (last_write[line] >= cycle) return 1'b1;
    foreach (beat_queue[index]) begin
      if (beat_queue[index].txn_id == txn_t'(line)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic dat_be_e random_be_sel();
    case ($urandom_range(
        0, 2
    ))
      0: return DAT_BE_ALL;
      1: return DAT_BE_WRITTEN;
      default: return DAT_BE_NO_MEMORY;
    endcase
  endfunction

  function automatic dat_send_t random_send(input int line);
    dat_send_t request;
    request = '0;
    request.id = id_t'(line);
    request.tgt_id = node_t'($urandom_range(0, 255));
    request.txn_id = txn_t'($urandom_range(0, 4095));
    request.opcode = ($urandom_range(0, 1) == 0) ? DAT_COMP_DATA : DAT_NON_COPY_BACK_WR_DATA;
    request.resp = resp_e'($urandom_range(0, 7));
    request.resp_err = resperr_e'($urandom_range(0, 3));
    request.dbid = txn_t'($urandom_range(0, 4095));
    request.qos = qos_t'($urandom_range(0, 15));
    request.be_sel = random_be_sel();
    request.zero_data = ($urandom_range(0, 15) == 0);
    return request;
  endfunction

  function automatic dat_flit_t random_beat(input int line);
    dat_flit_t flit;
    dat_op_e   opcodes[7];
    opcodes = '{
        DAT_COPY_BACK_WR_DATA,
        DAT_NON_COPY_BACK_WR_DATA,
        DAT_SNP_RESP_DATA,
        DAT_SNP_RESP_DATA_PTL,
        DAT_SNP_RESP_DATA_FWDED,
        DAT_COMP_DATA,
        DAT_WRITE_DATA_CANCEL
    };
    flit = '0;
    flit.qos = qos_t'($urandom_range(0, 15));
    flit.tgt_id = home_nid;
    flit.txn_id = txn_t'(line);
    flit.opcode = opcodes[$urandom_range(0, 6)];
    flit.src_id = (flit.opcode == DAT_COMP_DATA) ? sn_nid : requester_of(line);
    if ($urandom_range(0, 9) == 0) flit.src_id = node_t'($urandom_range(0, 255));
    flit.resp = resp_e'($urandom_range(0, 7));
    flit.data_id = dataid_t'($urandom_range(0, 1));
    if (paired_beats) begin
      flit.data_id = dataid_t'(next_beat);
      next_beat = !next_beat;
    end
    flit.be = random_be();
    if (paired_beats) begin
      flit.be = (random32() | 32'h1) & 32'h7fff_ffff;
    end
    flit.data = random_data();
    return flit;
  endfunction

  // A snoop beat that the snoop engine does not count toward its job is
  // flagged in the cycle after it arrives and must not be merged
  task automatic push_beat(input dat_flit_t flit, input bit counted = 1'b1);
    beat_queue.push_back(flit);
    counted_queue.push_back(counted);
  endtask

  task automatic drive_beat(input dat_flit_t flit, input bit counted);
    int line;
    rxdat_valid <= 1'b1;
    rxdat <= flit;
    if (flit.txn_id < TXN_W'(NUM_ID)) begin
      line = int'(flit.txn_id);
      if (lock_count[line] != 0) begin
        $fatal(1, "%s: testbench wrote line %0d while a send is pending", phase, line);
      end
      last_write[line] = cycle;
    end
    counted_next = counted && rank_of(flit.opcode) == RANK_SNP;
    if (expected_now(flit) && (counted || rank_of(flit.opcode) != RANK_SNP)) begin
      model_write(flit);
      if (rank_of(flit.opcode) == RANK_REQ) model_req_seen[int'(flit.txn_id)][flit.data_id[0]] = 1'b1;
      if (rank_of(flit.opcode) == RANK_MEM) model_mem_seen[int'(flit.txn_id)][flit.data_id[0]] = 1'b1;
    end else if (flit.txn_id != SINK_DBID && !logged_elsewhere(flit)) begin
      expect_err.push_back('{src_id: flit.src_id, txn_id: flit.txn_id});
    end
  endtask

  task automatic drive_inputs();
    bit [NUM_ID-1:0] cleared;
    cleared = '0;

    // Expect vectors
    if (random_on && $urandom_range(0, 99) < flip_percent) begin
      int line;
      line = $urandom_range(0, NUM_ID - 1);
      case ($urandom_range(
          0, 2
      ))
        0: model_expect_req[line] = !model_expect_req[line];
        1: begin
          if (model_expect_snp[line] || lock_count[line] == 0) begin
            model_expect_snp[line] = !model_expect_snp[line];
          end
        end
        default: model_expect_mem[line] = !model_expect_mem[line];
      endcase
    end

    // A snoop round that opens empties the line's snoop mask. The buffer
    // clears it in the cycle it sees the expect bit rise, before any send
    // raised in that cycle can read it.
    for (int line = 0; line < NUM_ID; line++) begin
      if (model_expect_snp[line] && expect_snp[line] === 1'b0) begin
        if (lock_count[line] != 0) begin
          $fatal(1, "%s: testbench opened a snoop round on busy line %0d", phase, line);
        end
        for (int index = 0; index < LINE_BYTES; index++) model_snp[line][index] = 1'b0;
      end
    end
    expect_req <= model_expect_req;
    expect_snp <= model_expect_snp;
    expect_mem <= model_expect_mem;
    expect_operand <= model_expect_operand;

    // Atomic issue, held until taken
    if (!atomic_valid || atomic_ready) begin
      if (atomic_queue.size() != 0) begin
        atomic_valid <= 1'b1;
        atomic_issue <= atomic_queue.pop_front();
      end else begin
        atomic_valid <= 1'b0;
      end
    end

    // Sends
    for (int client = 0; client < DB_CLIENTS; client++) begin
      if (!send_valid[client] || send_ready[client]) begin
        dat_send_t request;
        bit raise;
        int line;
        raise = 1'b0;
        if (client_queue[client].size() != 0) begin
          if (!line_busy(int'(client_queue[client][0].id))) begin
            request = client_queue[client].pop_front();
            raise   = 1'b1;
          end
        end else if (random_on && $urandom_range(0, 99) < send_percent) begin
          line = pick_free_line(1'b0);
          if (line >= 0) begin
            request = random_send(line);
            raise   = 1'b1;
          end
        end
        if (raise) begin
          if (last_write[int'(request.id)] >= cycle) begin
            $fatal(1, "%s: testbench raised a send on line %0d in its write cycle", phase,
                   request.id);
          end
          lock_count[int'(request.id)]++;
          send_valid[client] <= 1'b1;
          send[client] <= request;
        end else begin
          send_valid[client] <= 1'b0;
          send[client] <= 'x;
        end
      end
    end

    // Clears, never in the cycle after a write to the line
    alloc_valid <= 1'b0;
    binv_clear_valid <= 1'b0;
    if (alloc_queue.size() != 0) begin
      int line;
      line = alloc_queue.pop_front();
      if (lock_count[line] != 0 || last_write[line] >= cycle - 1) begin
        $fatal(1, "%s: testbench cleared busy line %0d", phase, line);
      end
      alloc_valid <= 1'b1;
      alloc <= alloc_template[line];
      model_clear(line);
      model_copyback[line] = copyback_request(alloc_template[line].opcode);
      cleared[line] = 1'b1;
    end else if (random_on && $urandom_range(0, 99) < clear_percent) begin
      int line;
      line = pick_free_line(1'b1);
      if (line >= 0 && last_write[line] < cycle - 1) begin
        req_op_e opcode;
        opcode = random_write_opcode();
        alloc_valid <= 1'b1;
        alloc <= '0;
        alloc.id <= id_t'(line);
        alloc.src_id <= requester_of(line);
        alloc.opcode <= opcode;
        model_clear(line);
        model_copyback[line] = copyback_request(opcode);
        cleared[line] = 1'b1;
      end
    end
    if (random_on && $urandom_range(0, 99) < clear_percent) begin
      int line;
      line = pick_free_line(1'b1);
      if (line >= 0 && !cleared[line] && last_write[line] < cycle - 1) begin
        binv_clear_valid <= 1'b1;
        binv_clear_id <= id_t'(line);
        model_clear(line);
      end
    end

    // RXDAT, and the snoop engine's count of the beat before
    snp_beat_counted <= counted_next;
    counted_next = 1'b0;
    rxdat_valid <= 1'b0;
    rxdat <= 'x;
    if (beat_queue.size() != 0) begin
      drive_beat(beat_queue.pop_front(), counted_queue.pop_front());
    end else if (random_on && $urandom_range(0, 99) < rx_percent) begin
      dat_flit_t flit;
      int line;
      line = pick_free_line(1'b1);
      if (line >= 0) begin
        flit = random_beat(line);
        if ($urandom_range(0, 99) < odd_percent) begin
          case ($urandom_range(
              0, 3
          ))
            0: flit.txn_id = SINK_DBID;
            1: flit.txn_id = txn_t'($urandom_range(NUM_ID, 4094));
            2: flit.data_id[1] = 1'b1;
            default: flit.opcode = dat_op_e'(4'h8);
          endcase
        end
        drive_beat(flit, $urandom_range(0, 99) >= stray_percent);
      end
    end

    dat_ready <= !random_on || ($urandom_range(0, 99) < ready_percent);

    // Seen beats are forgotten while their source is not expected
    for (int line = 0; line < NUM_ID; line++) begin
      for (int beat = 0; beat < BEATS; beat++) begin
        if (!model_expect_req[line]) model_req_seen[line][beat] = 1'b0;
        if (!model_expect_mem[line]) model_mem_seen[line][beat] = 1'b0;
      end
    end
  endtask

  // ------------------------------------------------------------------
  // Clocked loop
  // ------------------------------------------------------------------

  bit run_loop;

  initial begin
    run_loop = 1'b0;
    cycle = 0;
    wait (run_loop);
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "%s: watchdog after %0d cycles", phase, cycle);
      if (rst_n) begin
        check_outputs();
        drive_inputs();
      end
    end
  end

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic drain();
    int waited;
    waited = 0;
    while (beat_queue.size() != 0 || expect_dat.size() != 0 || sent_due.size() != 0 ||
           atomic_queue.size() != 0 || expect_done.size() != 0 || atomic_valid ||
           client_queue[0].size() != 0 || client_queue[1].size() != 0 ||
           client_queue[2].size() != 0 || send_valid[0] || send_valid[1] || send_valid[2]) begin
      @(posedge clk);
      waited++;
      if (waited > DRAIN_LIMIT) begin
        $fatal(1, "%s: drain stuck with %0d beats and %0d sends outstanding", phase,
               expect_dat.size(), sent_due.size());
      end
    end
    // No new beats while the last error events come out
    begin
      bit random_was_on;
      random_was_on = random_on;
      random_on = 1'b0;
      wait_cycles(4);
      random_on = random_was_on;
    end
    if (expect_err.size() != 0) begin
      $fatal(1, "%s: %0d expected o_err events never came", phase, expect_err.size());
    end
  endtask

  function automatic dat_flit_t make_beat(input int line, input dat_op_e opcode, input int beat,
                                          input be_t be, input data_t data);
    dat_flit_t flit;
    flit = '0;
    flit.tgt_id = home_nid;
    flit.src_id = (opcode == DAT_COMP_DATA) ? sn_nid : requester_of(line);
    flit.txn_id = txn_t'(line);
    flit.opcode = opcode;
    flit.data_id = dataid_t'(beat);
    flit.be = be;
    flit.data = data;
    return flit;
  endfunction

  function automatic data_t fill(input byte unsigned value);
    return {BE_W{value}};
  endfunction

  function automatic dat_send_t line_send(input int line, input dat_be_e be_sel);
    dat_send_t request;
    request = '0;
    request.id = id_t'(line);
    request.tgt_id = 8'h21;
    request.txn_id = txn_t'(32'h100 + line);
    request.opcode = DAT_COMP_DATA;
    request.resp = RESP_UC;
    request.be_sel = be_sel;
    return request;
  endfunction

  // Directed line contents, checked by value as well as by the model
  task automatic check_line(input int line, input byte unsigned want[LINE_BYTES],
                            input bit want_valid[LINE_BYTES]);
    for (int index = 0; index < LINE_BYTES; index++) begin
      bit valid;
      valid = model_req[line][index] || model_snp[line][index] || model_mem[line][index];
      if (valid != want_valid[index] || (valid && model_value[line][index] != want[index])) begin
        $fatal(1, "%s: model line %0d byte %0d expected %02h/%0b, has %02h/%0b", phase, line,
               index, want[index], want_valid[index], model_value[line][index], valid);
      end
    end
    passed++;
  endtask

  // Every line takes the data of its requester, its snoops and memory
  function automatic void expect_every_source();
    model_expect_req = '1;
    model_expect_snp = '1;
    model_expect_mem = '1;
  endfunction

  task automatic directed_merge();
    byte unsigned want[LINE_BYTES];
    bit want_valid[LINE_BYTES];
    expect_every_source();

    // Requester bytes 0-3 first, then a full snoop line
    phase = "requester_before_snoop";
    push_beat(make_beat(5, DAT_NON_COPY_BACK_WR_DATA, 0, 32'h0000_000f, fill(8'hA1)));
    push_beat(make_beat(5, DAT_NON_COPY_BACK_WR_DATA, 1, 32'h0000_0000, fill(8'hA1)));
    push_beat(make_beat(5, DAT_SNP_RESP_DATA, 0, '1, fill(8'hB2)));
    push_beat(make_beat(5, DAT_SNP_RESP_DATA, 1, '1, fill(8'hB2)));
    wait_cycles(6);
    for (int index = 0; index < LINE_BYTES; index++) begin
      want[index] = (index < 4) ? 8'hA1 : 8'hB2;
      want_valid[index] = 1'b1;
    end
    check_line(5, want, want_valid);
    client_queue[0].push_back(line_send(5, DAT_BE_WRITTEN));
    drain();

    // A full snoop line, then requester bytes 8-11 in the very next cycles
    phase = "requester_after_snoop";
    push_beat(make_beat(6, DAT_SNP_RESP_DATA, 0, '1, fill(8'hC3)));
    push_beat(make_beat(6, DAT_COPY_BACK_WR_DATA, 0, 32'h0000_0f00, fill(8'hD4)));
    push_beat(make_beat(6, DAT_SNP_RESP_DATA, 1, '1, fill(8'hC3)));
    push_beat(make_beat(6, DAT_COPY_BACK_WR_DATA, 1, 32'h8000_0000, fill(8'hD4)));
    wait_cycles(6);
    for (int index = 0; index < LINE_BYTES; index++) begin
      want[index] = ((index >= 8 && index < 12) || index == 63) ? 8'hD4 : 8'hC3;
    end
    check_line(6, want, want_valid);
    client_queue[1].push_back(line_send(6, DAT_BE_WRITTEN));
    drain();

    // Partial requester and snoop data, then memory fills the holes
    phase = "memory_fills_holes";
    push_beat(make_beat(7, DAT_NON_COPY_BACK_WR_DATA, 0, 32'h0000_00ff, fill(8'h11)));
    push_beat(make_beat(7, DAT_SNP_RESP_DATA_PTL, 0, 32'h00ff_0f00, fill(8'h22)));
    push_beat(make_beat(7, DAT_SNP_RESP_DATA_PTL, 1, 32'h0000_ff00, fill(8'h22)));
    push_beat(make_beat(7, DAT_COMP_DATA, 0, '1, fill(8'h33)));
    push_beat(make_beat(7, DAT_COMP_DATA, 1, '1, fill(8'h33)));
    wait_cycles(8);
    for (int index = 0; index < LINE_BYTES; index++) begin
      if (index < 8) want[index] = 8'h11;
      else if ((index >= 8 && index < 12) || (index >= 16 && index < 24)) want[index] = 8'h22;
      else if (index >= 40 && index < 48) want[index] = 8'h22;
      else want[index] = 8'h33;
    end
    check_line(7, want, want_valid);
    client_queue[2].push_back(line_send(7, DAT_BE_ALL));
    drain();

    // Memory first, snoop over it, requester over both. The second memory
    // beat 0 repeats a beat, so it is dropped and logged.
    phase = "memory_then_snoop_then_requester";
    push_beat(make_beat(8, DAT_COMP_DATA, 1, '1, fill(8'h44)));
    push_beat(make_beat(8, DAT_COMP_DATA, 0, '1, fill(8'h44)));
    push_beat(make_beat(8, DAT_SNP_RESP_DATA_PTL, 0, 32'hffff_0000, fill(8'h55)));
    push_beat(make_beat(8, DAT_NON_COPY_BACK_WR_DATA, 0, 32'h00ff_00ff, fill(8'h66)));
    push_beat(make_beat(8, DAT_COMP_DATA, 0, '1, fill(8'h77)));
    wait_cycles(8);
    for (int index = 0; index < LINE_BYTES; index++) begin
      if (index >= 32) want[index] = 8'h44;
      else if (index < 8 || (index >= 16 && index < 24)) want[index] = 8'h66;
      else if (index >= 24) want[index] = 8'h55;
      else want[index] = 8'h44;
    end
    check_line(8, want, want_valid);
    client_queue[0].push_back(line_send(8, DAT_BE_WRITTEN));
    drain();

    // One word written byte by byte in consecutive cycles, sent the cycle
    // after. Snoop data from several holders may hit one word like this.
    phase = "back_to_back_same_word";
    for (int index = 0; index < 6; index++) begin
      push_beat(
          make_beat(9, DAT_SNP_RESP_DATA_PTL, 1, be_t'(1) << index, fill(byte'(32'h80 + index))
          ));
    end
    client_queue[0].push_back(line_send(9, DAT_BE_WRITTEN));
    drain();
    for (int index = 0; index < LINE_BYTES; index++) begin
      want_valid[index] = (index >= 32 && index < 38);
      want[index] = byte'(32'h80 + index - 32);
    end
    check_line(9, want, want_valid);

    // Beat 0 merged in the cycle before its send is taken, so the first read
    // of the send meets the write of that word
    phase = "send_meets_write";
    push_beat(make_beat(12, DAT_COMP_DATA, 1, '1, fill(8'h5A)));
    push_beat(make_beat(12, DAT_COMP_DATA, 0, '1, fill(8'h5A)));
    push_beat(make_beat(12, DAT_SNP_RESP_DATA_PTL, 0, 32'h0000_ff00, fill(8'hA5)));
    client_queue[2].push_back(line_send(12, DAT_BE_WRITTEN));
    drain();
    for (int index = 0; index < LINE_BYTES; index++) begin
      want_valid[index] = 1'b1;
      want[index] = (index >= 8 && index < 16) ? 8'hA5 : 8'h5A;
    end
    check_line(12, want, want_valid);

    // Clear on allocation, then a partial line
    phase = "clear_then_partial";
    wait_cycles(2);
    alloc_queue.push_back(6);
    wait_cycles(2);
    push_beat(make_beat(6, DAT_SNP_RESP_DATA_PTL, 0, 32'h0000_0003, fill(8'h99)));
    wait_cycles(4);
    for (int index = 0; index < LINE_BYTES; index++) begin
      want_valid[index] = (index < 2);
      want[index] = 8'h99;
    end
    check_line(6, want, want_valid);
    client_queue[1].push_back(line_send(6, DAT_BE_WRITTEN));
    drain();
  endtask

  // Beats that must not be merged: write data or memory data from another
  // node, a repeated write data beat, and DataID 2 or 3. Only the memory beats
  // are logged here. The stray memory beat must not close its beat either, so
  // the subordinate's beat 0 that follows it is still merged.
  task automatic directed_beat_checks();
    byte unsigned want[LINE_BYTES];
    bit want_valid[LINE_BYTES];
    dat_flit_t flit;
    phase = "beat_checks";
    expect_every_source();
    alloc_queue.push_back(13);
    wait_cycles(3);
    flit = make_beat(13, DAT_NON_COPY_BACK_WR_DATA, 0, 32'h0000_000f, fill(8'h31));
    flit.src_id = 8'h22;
    push_beat(flit);
    push_beat(make_beat(13, DAT_NON_COPY_BACK_WR_DATA, 0, 32'h0000_00f0, fill(8'h32)));
    push_beat(make_beat(13, DAT_NON_COPY_BACK_WR_DATA, 0, 32'h0000_0f00, fill(8'h33)));
    push_beat(make_beat(13, DAT_NON_COPY_BACK_WR_DATA, 2, '1, fill(8'h34)));
    push_beat(make_beat(13, DAT_COMP_DATA, 3, '1, fill(8'h35)));
    push_beat(make_beat(13, DAT_COMP_DATA, 1, '1, fill(8'h36)));
    flit = make_beat(13, DAT_COMP_DATA, 0, '1, fill(8'h37));
    flit.src_id = requester_of(13);
    push_beat(flit);
    push_beat(make_beat(13, DAT_COMP_DATA, 0, '1, fill(8'h38)));
    wait_cycles(8);
    for (int index = 0; index < LINE_BYTES; index++) begin
      want_valid[index] = 1'b1;
      if (index >= 32) want[index] = 8'h36;
      else if (index >= 4 && index < 8) want[index] = 8'h32;
      else want[index] = 8'h38;
    end
    check_line(13, want, want_valid);
    client_queue[0].push_back(line_send(13, DAT_BE_WRITTEN));
    drain();
  endtask

  // Snoop beats that the snoop engine does not count are dropped before the
  // merge: a repeated beat 0 right behind the counted one, and a partial beat
  // 1 that memory data for the same word follows in the next cycle. Memory
  // then fills the bytes the stray beat would have taken, and a counted snoop
  // beat still lands over memory.
  task automatic directed_snoop_strays();
    byte unsigned want[LINE_BYTES];
    bit want_valid[LINE_BYTES];
    phase = "snoop_strays";
    expect_every_source();
    alloc_queue.push_back(16);
    wait_cycles(3);
    push_beat(make_beat(16, DAT_NON_COPY_BACK_WR_DATA, 0, 32'h0000_000f, fill(8'h61)));
    push_beat(make_beat(16, DAT_SNP_RESP_DATA, 0, '1, fill(8'h62)));
    push_beat(make_beat(16, DAT_SNP_RESP_DATA, 0, '1, fill(8'h63)), 1'b0);
    push_beat(make_beat(16, DAT_SNP_RESP_DATA_PTL, 1, 32'h0000_ff00, fill(8'h64)), 1'b0);
    push_beat(make_beat(16, DAT_COMP_DATA, 1, '1, fill(8'h65)));
    push_beat(make_beat(16, DAT_COMP_DATA, 0, '1, fill(8'h67)));
    push_beat(make_beat(16, DAT_SNP_RESP_DATA_PTL, 1, 32'h0000_00ff, fill(8'h66)));
    wait_cycles(10);
    for (int index = 0; index < LINE_BYTES; index++) begin
      want_valid[index] = 1'b1;
      if (index < 4) want[index] = 8'h61;
      else if (index < 32) want[index] = 8'h62;
      else if (index < 40) want[index] = 8'h66;
      else want[index] = 8'h65;
    end
    check_line(16, want, want_valid);
    client_queue[0].push_back(line_send(16, DAT_BE_WRITTEN));
    client_queue[1].push_back(line_send(16, DAT_BE_NO_MEMORY));
    drain();
  endtask

  task automatic directed_drops();
    phase = "drops";
    model_expect_req = '1;
    model_expect_snp = '0;
    model_expect_mem = '1;
    model_expect_mem[10] = 1'b0;
    push_beat(make_beat(10, DAT_SNP_RESP_DATA, 0, '1, fill(8'hEE)));
    push_beat(make_beat(10, DAT_COMP_DATA, 1, '1, fill(8'hEE)));
    begin
      dat_flit_t flit;
      flit = make_beat(0, DAT_COPY_BACK_WR_DATA, 0, '1, fill(8'hEE));
      flit.txn_id = SINK_DBID;
      push_beat(flit);
      flit.txn_id = 12'd100;
      push_beat(flit);
      flit.txn_id = 12'd11;
      flit.opcode = dat_op_e'(4'h0);
      push_beat(flit);
    end
    push_beat(make_beat(10, DAT_COPY_BACK_WR_DATA, 0, 32'h0000_00f0, fill(8'h12)));
    wait_cycles(10);
    client_queue[2].push_back(line_send(10, DAT_BE_WRITTEN));
    drain();
    model_expect_snp = '1;
    model_expect_mem = '1;
  endtask

  // WriteDataCancel is never merged and never closes a beat, and write data
  // with the opcode of the other kind of request is dropped the same way, so
  // the real beats that follow still land. The tracker logs both, so the
  // buffer logs only the beat with an unassigned opcode.
  task automatic directed_write_kinds();
    byte unsigned want[LINE_BYTES];
    bit want_valid[LINE_BYTES];
    dat_flit_t flit;
    phase = "cancel_and_write_kind";
    expect_every_source();
    alloc_template[22].opcode = REQ_WRITE_NO_SNP_FULL;
    alloc_template[23].opcode = REQ_WRITE_BACK_FULL;
    alloc_template[24].opcode = REQ_WRITE_UNIQUE_PTL;
    alloc_queue.push_back(22);
    alloc_queue.push_back(23);
    alloc_queue.push_back(24);
    wait_cycles(5);

    // WriteNoSnpFull
    push_beat(make_beat(22, DAT_WRITE_DATA_CANCEL, 0, '1, fill(8'hC0)));
    push_beat(make_beat(22, DAT_COPY_BACK_WR_DATA, 0, '1, fill(8'hC1)));
    push_beat(make_beat(22, DAT_NON_COPY_BACK_WR_DATA, 0, '1, fill(8'hA0)));
    push_beat(make_beat(22, DAT_WRITE_DATA_CANCEL, 1, '0, fill(8'hC2)));
    push_beat(make_beat(22, DAT_NON_COPY_BACK_WR_DATA, 1, '1, fill(8'hA1)));

    // WriteBackFull
    push_beat(make_beat(23, DAT_NON_COPY_BACK_WR_DATA, 1, '1, fill(8'hC3)));
    push_beat(make_beat(23, DAT_WRITE_DATA_CANCEL, 1, '1, fill(8'hC4)));
    push_beat(make_beat(23, DAT_COPY_BACK_WR_DATA, 1, '1, fill(8'hB1)));
    push_beat(make_beat(23, DAT_WRITE_DATA_CANCEL, 0, '0, fill(8'hC5)));
    push_beat(make_beat(23, DAT_COPY_BACK_WR_DATA, 0, '1, fill(8'hB0)));

    // WriteUniquePtl with a few bytes of beat 1, then the line from memory
    push_beat(make_beat(24, DAT_WRITE_DATA_CANCEL, 1, '0, fill(8'hC6)));
    push_beat(make_beat(24, DAT_NON_COPY_BACK_WR_DATA, 0, '0, fill(8'hC7)));
    push_beat(make_beat(24, DAT_NON_COPY_BACK_WR_DATA, 1, 32'h0000_ff00, fill(8'hD1)));
    push_beat(make_beat(24, DAT_COMP_DATA, 0, '1, fill(8'hE0)));
    push_beat(make_beat(24, DAT_COMP_DATA, 1, '1, fill(8'hE1)));

    // Cancels where no write data is expected, and an unassigned opcode
    model_expect_req[25] = 1'b0;
    push_beat(make_beat(25, DAT_WRITE_DATA_CANCEL, 0, '0, fill(8'hC8)));
    flit = make_beat(25, DAT_WRITE_DATA_CANCEL, 2, '0, fill(8'hC9));
    push_beat(flit);
    flit.txn_id = 12'd100;
    push_beat(flit);
    flit.txn_id = SINK_DBID;
    push_beat(flit);
    push_beat(make_beat(22, dat_op_e'(4'hF), 0, '1, fill(8'hCA)));
    wait_cycles(24);
    model_expect_req[25] = 1'b1;

    for (int index = 0; index < LINE_BYTES; index++) begin
      want_valid[index] = 1'b1;
      want[index] = (index < 32) ? 8'hA0 : 8'hA1;
    end
    check_line(22, want, want_valid);
    for (int index = 0; index < LINE_BYTES; index++) begin
      want[index] = (index < 32) ? 8'hB0 : 8'hB1;
    end
    check_line(23, want, want_valid);
    for (int index = 0; index < LINE_BYTES; index++) begin
      if (index < 32) want[index] = 8'hE0;
      else if (index >= 40 && index < 48) want[index] = 8'hD1;
      else want[index] = 8'hE1;
    end
    check_line(24, want, want_valid);
    check_line_be(22, DAT_BE_NO_MEMORY, '1);
    check_line_be(23, DAT_BE_NO_MEMORY, '1);
    check_line_be(24, DAT_BE_NO_MEMORY, 64'h0000_ff00_0000_0000);
    client_queue[0].push_back(line_send(22, DAT_BE_WRITTEN));
    client_queue[1].push_back(line_send(23, DAT_BE_NO_MEMORY));
    client_queue[2].push_back(line_send(24, DAT_BE_NO_MEMORY));
    client_queue[0].push_back(line_send(24, DAT_BE_WRITTEN));
    drain();
  endtask

  // Byte enables the model gives a line, against values written out by hand
  task automatic check_line_be(input int line, input dat_be_e be_sel, input line_mask_t want);
    line_mask_t seen;
    for (int position = 0; position < LINE_BYTES; position++) begin
      seen[position] = model_be(line, be_sel, position);
    end
    if (seen != want) begin
      $fatal(1, "%s: model line %0d %s byte enables expected %h, has %h", phase, line,
             be_sel.name(), want, seen);
    end
    passed++;
  endtask

  // A write-back after a failed home read leaves out the memory bytes. Memory
  // fills every byte here, and a snooped byte under a requester byte still
  // counts once.
  task automatic directed_no_memory();
    byte unsigned want[LINE_BYTES];
    bit want_valid[LINE_BYTES];
    phase = "no_memory_bytes";
    expect_every_source();
    push_beat(make_beat(14, DAT_NON_COPY_BACK_WR_DATA, 0, 32'h0000_00ff, fill(8'h11)));
    push_beat(make_beat(14, DAT_SNP_RESP_DATA_PTL, 0, 32'h0000_fff0, fill(8'h22)));
    push_beat(make_beat(14, DAT_SNP_RESP_DATA_PTL, 1, 32'h0000_000f, fill(8'h22)));
    push_beat(make_beat(14, DAT_COMP_DATA, 0, '1, fill(8'h33)));
    push_beat(make_beat(14, DAT_COMP_DATA, 1, '1, fill(8'h33)));
    wait_cycles(8);
    for (int index = 0; index < LINE_BYTES; index++) begin
      want_valid[index] = 1'b1;
      if (index < 8) want[index] = 8'h11;
      else if (index < 16 || (index >= 32 && index < 36)) want[index] = 8'h22;
      else want[index] = 8'h33;
    end
    check_line(14, want, want_valid);
    check_line_be(14, DAT_BE_NO_MEMORY, 64'h0000_000f_0000_ffff);
    check_line_be(14, DAT_BE_WRITTEN, '1);
    client_queue[1].push_back(line_send(14, DAT_BE_NO_MEMORY));
    client_queue[0].push_back(line_send(14, DAT_BE_WRITTEN));
    client_queue[2].push_back(line_send(14, DAT_BE_ALL));
    drain();

    // Only memory data, so nothing may be written
    phase = "no_memory_bytes_memory_only";
    push_beat(make_beat(15, DAT_COMP_DATA, 1, '1, fill(8'h44)));
    push_beat(make_beat(15, DAT_COMP_DATA, 0, '1, fill(8'h44)));
    wait_cycles(6);
    check_line_be(15, DAT_BE_NO_MEMORY, '0);
    client_queue[1].push_back(line_send(15, DAT_BE_NO_MEMORY));
    drain();

    // A full snoop line, then a second snoop round that returns part of the
    // line, as the follow-up after a lost dirty line does. Only the second
    // round's bytes count as written.
    phase = "second_snoop_round";
    push_beat(make_beat(17, DAT_SNP_RESP_DATA, 0, '1, fill(8'hB1)));
    push_beat(make_beat(17, DAT_SNP_RESP_DATA, 1, '1, fill(8'hB1)));
    wait_cycles(6);
    model_expect_snp[17] = 1'b0;
    wait_cycles(2);
    model_expect_snp[17] = 1'b1;
    push_beat(make_beat(17, DAT_SNP_RESP_DATA_PTL, 0, 32'hff00_0f0f, fill(8'hC2)));
    push_beat(make_beat(17, DAT_SNP_RESP_DATA_PTL, 1, 32'h0000_00ff, fill(8'hC2)));
    wait_cycles(6);
    for (int index = 0; index < LINE_BYTES; index++) begin
      want_valid[index] = ((64'h0000_00ff_ff00_0f0f >> index) & 64'h1) != 0;
      want[index] = 8'hC2;
    end
    check_line(17, want, want_valid);
    check_line_be(17, DAT_BE_NO_MEMORY, 64'h0000_00ff_ff00_0f0f);
    check_line_be(17, DAT_BE_WRITTEN, 64'h0000_00ff_ff00_0f0f);
    client_queue[1].push_back(line_send(17, DAT_BE_NO_MEMORY));
    client_queue[2].push_back(line_send(17, DAT_BE_ALL));
    drain();
  endtask

  // Two lines on two clients at once, with TXDAT always ready
  task automatic directed_full_rate();
    longint first;
    phase = "full_rate_two_clients";
    wait_cycles(4);
    dat_cycles.delete();
    client_queue[0].push_back(line_send(20, DAT_BE_WRITTEN));
    client_queue[1].push_back(line_send(21, DAT_BE_ALL));
    drain();
    if (dat_cycles.size() != 4) $fatal(1, "%s: %0d beats, expected 4", phase, dat_cycles.size());
    first = dat_cycles[0];
    for (int index = 1; index < 4; index++) begin
      if (dat_cycles[index] != first + longint'(index)) begin
        $fatal(1, "%s: beat %0d left in cycle %0d, expected %0d", phase, index,
               dat_cycles[index] - first, index);
      end
    end
    passed++;
    $display("tb_databuf: two lines on two clients took %0d TXDAT cycles",
             dat_cycles[3] - first + 1);
  endtask

  // A long stream from all three clients, with RXDAT idle, in every cycle
  // with random beats, or in every cycle as beat 0 then beat 1 of each line
  // with every beat merged
  task automatic stream(input int mode);
    longint span;
    case (mode)
      0: phase = "stream";
      1: phase = "stream_with_rxdat";
      default: phase = "stream_with_paired_rxdat";
    endcase
    wait_cycles(4);
    dat_cycles.delete();
    for (int index = 0; index < STREAM_SENDS; index++) begin
      client_queue[index%DB_CLIENTS].push_back(line_send(30 + index, random_be_sel()));
    end
    if (mode != 0) begin
      random_on = 1'b1;
      paired_beats = (mode == 2);
      next_beat = 1'b0;
      rx_percent = 100;
      send_percent = 0;
      ready_percent = 100;
      clear_percent = 0;
      flip_percent = 0;
      odd_percent = 0;
    end
    drain();
    random_on = 1'b0;
    paired_beats = 1'b0;
    span = dat_cycles[dat_cycles.size()-1] - dat_cycles[0] + 1;
    $display("tb_databuf: %s sent %0d lines in %0d TXDAT cycles", phase, STREAM_SENDS, span);
    if (mode == 0 && span != 2 * STREAM_SENDS) begin
      $fatal(1, "%s: %0d lines took %0d cycles, expected %0d", phase, STREAM_SENDS, span,
             2 * STREAM_SENDS);
    end
    if (mode == 2 && span > 2 * STREAM_SENDS + 1) begin
      $fatal(1, "%s: %0d lines took %0d cycles, expected at most %0d", phase, STREAM_SENDS, span,
             2 * STREAM_SENDS + 1);
    end
    if (mode != 1) passed++;
    drain();
  endtask

  task automatic random_phase(input string name, input int unsigned rx, input int unsigned snd,
                              input int unsigned ready, input int unsigned clear);
    phase = name;
    random_on = 1'b1;
    rx_percent = rx;
    send_percent = snd;
    ready_percent = ready;
    clear_percent = clear;
    flip_percent = 5;
    odd_percent = 3;
    stray_percent = 10;
    wait_cycles(RANDOM_CYCLES);
    stray_percent = 0;
    random_on = 1'b0;
    drain();
  endtask


  // ------------------------------------------------------------------
  // Atomic path
  // ------------------------------------------------------------------

  function automatic int random_atomic_opcode();
    int pick;
    pick = $urandom_range(0, 17);
    if (pick < 16) return 'h20 + pick;
    return (pick == 16) ? 'h30 : 'h31;
  endfunction

  function automatic int random_atomic_size(input int opcode);
    if (opcode == 'h31) return $urandom_range(1, 5);
    return $urandom_range(0, 3);
  endfunction

  function automatic line_bits_t model_line(input int line);
    line_bits_t bits;
    for (int position = 0; position < LINE_BYTES; position++) begin
      bits[position*8+:8] = model_value[line][position];
    end
    return bits;
  endfunction

  // Allocate a line to an atomic, the next allocation of that line included
  task automatic atomic_alloc(input int line, input int opcode, input int size, input int offset);
    alloc_template[line].opcode = req_op_e'(opcode);
    alloc_template[line].size = size_t'(size);
    alloc_template[line].addr = pa_t'(offset);
    alloc_queue.push_back(line);
  endtask

  // Line contents, beat 0 then beat 1, from memory, a snoop, or a partial
  // snoop that memory completes
  task automatic atomic_fill(input int line, input int source, input line_bits_t value);
    be_t snoop_be[BEATS];
    snoop_be[0] = random32();
    snoop_be[1] = random32();
    for (int beat = 0; beat < BEATS; beat++) begin
      if (source != 0) begin
        push_beat(make_beat(line, (source == 1) ? DAT_SNP_RESP_DATA :
                                       DAT_SNP_RESP_DATA_PTL, beat, (source == 1) ? '1 :
                                       snoop_be[beat], value[beat*DATA_W+:DATA_W]));
      end
    end
    if (source != 1) begin
      line_bits_t memory;
      memory = {random_data(), random_data()};
      for (int position = 0; position < LINE_BYTES; position++) begin
        if (source == 2 && snoop_be[position/BE_W][position%BE_W]) begin
          memory[position*8+:8] = 8'h00;
        end else begin
          memory[position*8+:8] = value[position*8+:8];
        end
      end
      for (int beat = 0; beat < BEATS; beat++) begin
        push_beat(make_beat(line, DAT_COMP_DATA, beat, '1, memory[beat*DATA_W+:DATA_W]));
      end
    end
  endtask

  // Operand beats at Addr[5:0] upward, the other beat with BE = 0. A hole in
  // BE inside the window counts as zero, and bytes outside BE carry junk.
  task automatic atomic_operand(input int line, input int size, input int offset, input bit hole,
                                input resperr_e beat_err, input line_bits_t preset,
                                output line_bits_t operand);
    line_bits_t raw;
    logic [2*BE_W-1:0] be;
    raw = {random_data(), random_data()};
    for (int position = offset; position < offset + (1 << size); position++) begin
      if (preset != '0) raw[position*8+:8] = preset[position*8+:8];
    end
    be = '0;
    for (int index = 0; index < (1 << size); index++) be[offset+index] = 1'b1;
    if (hole && size > 0) be[offset] = 1'b0;
    for (int position = 0; position < LINE_BYTES; position++) begin
      operand[position*8+:8] = be[position] ? raw[position*8+:8] : 8'h00;
    end
    for (int beat = 0; beat < BEATS; beat++) begin
      dat_flit_t flit;
      flit = make_beat(line, DAT_NON_COPY_BACK_WR_DATA, beat, be[beat*BE_W+:BE_W],
                       raw[beat*DATA_W+:DATA_W]);
      flit.resp_err = (beat == offset / 32) ? beat_err : RESPERR_OK;
      push_beat(flit);
    end
  endtask

  // Expected result from the reference, and the issue with its done report
  task automatic atomic_issue_line(input int line, input bit line_err, input bit operand_err,
                                   input line_bits_t operand);
    line_bits_t data_line;
    line_bits_t old_line;
    logic [2*BE_W-1:0] write_mask;
    logic [2*BE_W-1:0] target_mask;
    atomic_issue_t issue;
    atomic_done_t done;
    alloc_t request;
    request = alloc_template[line];
    atomic_ref(int'(request.opcode), int'(request.size), int'(request.addr[5:0]),
               model_line(line), operand, line_err, operand_err, data_line, write_mask, old_line,
               target_mask);
    atomic_after[line] = data_line;
    for (int position = 0; position < LINE_BYTES; position++) begin
      atomic_old[line][position] = old_line[position*8+:8];
      atomic_target[line][position] = target_mask[position];
    end
    issue.id = id_t'(line);
    issue.line_err = line_err;
    done.id = id_t'(line);
    done.error = line_err || operand_err;
    atomic_queue.push_back(issue);
    expect_done.push_back(done);
  endtask

  task automatic wait_atomics();
    int waited;
    waited = 0;
    while (atomic_queue.size() != 0 || expect_done.size() != 0 || atomic_valid) begin
      @(posedge clk);
      waited++;
      if (waited > ATOMIC_DONE_LIMIT) begin
        $fatal(1, "%s: %0d atomic results never came", phase, expect_done.size());
      end
    end
  endtask

  // CompData with the old target value, then the whole line as for memory
  task automatic atomic_sends(input int line, input int client);
    dat_send_t request;
    request = line_send(line, DAT_BE_ATOMIC);
    request.resp = RESP_I;
    client_queue[client].push_back(request);
    client_queue[(client+1)%DB_CLIENTS].push_back(line_send(line, DAT_BE_ALL));
  endtask

  // One atomic from allocation to both sends
  task automatic atomic_case(input string name, input int line, input int opcode, input int size,
                             input int offset, input int source, input bit line_err,
                             input resperr_e operand_err, input line_bits_t value,
                             input line_bits_t operand_value);
    line_bits_t operand;
    phase = name;
    atomic_alloc(line, opcode, size, offset);
    wait_cycles(3);
    atomic_fill(line, source, value);
    model_expect_req[line] = 1'b0;
    model_expect_operand[line] = 1'b1;
    wait_cycles(6);
    atomic_operand(line, size, offset, 1'b0, operand_err, operand_value, operand);
    wait_cycles(6);
    model_expect_operand[line] = 1'b0;
    atomic_issue_line(line, line_err, operand_err != RESPERR_OK, operand);
    wait_atomics();
    atomic_sends(line, 0);
    drain();
    model_expect_req[line] = 1'b1;
  endtask

  task automatic directed_atomics();
    line_bits_t value;
    line_bits_t operand;
    expect_every_source();

    value = {random_data(), random_data()};
    atomic_case("atomic_memory_line", 40, 'h28, 3, 8, 0, 1'b0, RESPERR_OK, value, '0);
    atomic_case("atomic_snooped_line", 41, 'h2c, 2, 36, 1, 1'b0, RESPERR_OK, value, '0);
    atomic_case("atomic_merged_line", 42, 'h20, 0, 63, 2, 1'b0, RESPERR_OK, value, '0);
    atomic_case("atomic_swap", 43, 'h30, 3, 56, 2, 1'b0, RESPERR_OK, value, '0);
    atomic_case("atomic_operand_derr", 44, 'h28, 3, 0, 0, 1'b0, RESPERR_DERR, value, '0);
    atomic_case("atomic_operand_nderr", 45, 'h31, 5, 32, 1, 1'b0, RESPERR_NDERR, value, '0);
    atomic_case("atomic_bad_line", 46, 'h2e, 1, 6, 2, 1'b1, RESPERR_OK, value, '0);
    atomic_case("atomic_bad_line_and_operand", 47, 'h31, 2, 12, 0, 1'b1, RESPERR_DERR, value, '0);

    // A 32-byte compare whose compare half differs in one byte, and a 16-byte
    // compare that matches
    operand = {random_data(), random_data()};
    for (int index = 32; index < 48; index++) operand[index*8+:8] = value[index*8+:8];
    operand[36*8+:8] = ~value[36*8+:8];
    atomic_case("atomic_compare_fail", 48, 'h31, 5, 32, 0, 1'b0, RESPERR_OK, value, operand);
    operand = {random_data(), random_data()};
    for (int index = 16; index < 24; index++) operand[index*8+:8] = value[index*8+:8];
    atomic_case("atomic_compare_pass", 49, 'h31, 4, 16, 1, 1'b0, RESPERR_OK, value, operand);
  endtask

  // Many atomics issued back to back while RXDAT writes other lines in every
  // cycle, so results wait for the bank write port. Lines carry random
  // operations, sizes, sources and operand holes.
  task automatic random_atomics();
    int lines[ATOMIC_LINES];
    line_bits_t operands[ATOMIC_LINES];
    bit operand_bad[ATOMIC_LINES];
    bit line_bad[ATOMIC_LINES];
    for (int round = 0; round < ATOMIC_ROUNDS; round++) begin
      phase = $sformatf("random_atomics_round_%0d", round);
      for (int index = 0; index < ATOMIC_LINES; index++) begin
        int opcode;
        int size;
        lines[index] = 50 + index;
        opcode = random_atomic_opcode();
        size = random_atomic_size(opcode);
        atomic_alloc(lines[index], opcode, size,
                     (1 << size) * $urandom_range(0, (LINE_BYTES >> size) - 1));
      end
      wait_cycles(ATOMIC_LINES + 2);
      for (int index = 0; index < ATOMIC_LINES; index++) begin
        alloc_t request;
        resperr_e beat_err;
        request = alloc_template[lines[index]];
        model_expect_req[lines[index]] = 1'b0;
        model_expect_operand[lines[index]] = 1'b1;
        atomic_fill(lines[index], $urandom_range(0, 2), {random_data(), random_data()});
        beat_err = ($urandom_range(0, 9) == 0) ? RESPERR_DERR : RESPERR_OK;
        operand_bad[index] = (beat_err != RESPERR_OK);
        line_bad[index] = ($urandom_range(0, 9) == 0);
        atomic_operand(lines[index], int'(request.size), int'(request.addr[5:0]),
                       $urandom_range(0, 3) == 0, beat_err, '0, operands[index]);
      end
      while (beat_queue.size() != 0) @(posedge clk);
      wait_cycles(6);

      // Random traffic keeps off lines with a lock
      for (int index = 0; index < ATOMIC_LINES; index++) lock_count[lines[index]]++;
      random_on = 1'b1;
      rx_percent = 100;
      send_percent = 10;
      ready_percent = 80;
      clear_percent = 0;
      flip_percent = 0;
      odd_percent = 0;
      for (int index = 0; index < ATOMIC_LINES; index++) begin
        model_expect_operand[lines[index]] = 1'b0;
        atomic_issue_line(lines[index], line_bad[index], operand_bad[index], operands[index]);
      end
      wait_atomics();
      random_on = 1'b0;
      for (int index = 0; index < ATOMIC_LINES; index++) begin
        lock_count[lines[index]]--;
        model_expect_req[lines[index]] = 1'b1;
        atomic_sends(lines[index], index % DB_CLIENTS);
      end
      drain();
    end
    $display("tb_databuf: %0d atomic results, %0d cycles with a result waiting for its bank",
             atomic_done_seen, alu_write_waits);
    if (alu_write_waits == 0) $fatal(1, "%s: no result ever waited for its bank", phase);
    if (atomic_done_seen != 10 + ATOMIC_ROUNDS * ATOMIC_LINES) begin
      $fatal(1, "%s: %0d atomic results, expected %0d", phase, atomic_done_seen,
             10 + ATOMIC_ROUNDS * ATOMIC_LINES);
    end
    passed++;
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    passed = 0;
    phase = "reset";
    random_on = 1'b0;
    paired_beats = 1'b0;
    next_beat = 1'b0;
    stray_percent = 0;
    counted_next = 1'b0;
    snp_beat_counted = 1'b0;
    home_nid = 8'h3c;
    sn_nid = 8'h3d;
    rst_n = 1'b0;
    alloc_valid = 1'b0;
    alloc = '0;
    binv_clear_valid = 1'b0;
    binv_clear_id = '0;
    rxdat_valid = 1'b0;
    rxdat = '0;
    expect_req = '1;
    expect_snp = '1;
    expect_mem = '1;
    expect_every_source();
    dat_ready = 1'b1;
    expect_operand = '0;
    model_expect_operand = '0;
    atomic_valid = 1'b0;
    atomic_issue = '0;
    atomic_done_seen = 0;
    alu_write_waits = 0;
    for (int line = 0; line < NUM_ID; line++) begin
      alloc_template[line] = '0;
      alloc_template[line].id = id_t'(line);
      alloc_template[line].src_id = requester_of(line);
      alloc_template[line].opcode = (line == 6 || line == 10 || line >= 80) ?
          REQ_WRITE_BACK_FULL : REQ_WRITE_NO_SNP_FULL;
    end
    for (int client = 0; client < DB_CLIENTS; client++) begin
      send_valid[client] = 1'b0;
      send[client] = '0;
    end
    for (int line = 0; line < NUM_ID; line++) begin
      lock_count[line] = 0;
      last_write[line] = -10;
      model_clear(line);
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    run_loop = 1'b1;
    @(posedge clk);

    // Give every line its requester
    phase = "allocate_all";
    for (int line = 0; line < NUM_ID; line++) alloc_queue.push_back(line);
    wait_cycles(NUM_ID + 2);

    directed_merge();
    directed_beat_checks();
    directed_snoop_strays();
    directed_drops();
    directed_write_kinds();
    directed_no_memory();
    directed_full_rate();
    stream(0);
    stream(1);
    stream(2);
    random_phase("random_mixed", 50, 30, 100, 2);
    random_phase("random_rxdat_every_cycle", 100, 40, 70, 2);
    random_phase("random_backpressure", 100, 60, 20, 1);
    random_phase("random_sends_only", 10, 90, 90, 1);
    random_phase("random_sparse_sends", 100, 3, 100, 1);
    directed_atomics();
    random_atomics();

    $display("tb_databuf: %0d passed, 0 failed", passed);
    $finish;
  end

endmodule

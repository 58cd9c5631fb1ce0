// AXI memory port with the data buffer, against an AXI memory model that
// returns different IDs out of order, interleaves R beats and stalls every
// ready. Lines written by a requester are checked in memory after B, and
// lines read are checked in the buffer or in the direct CompData. The model
// can also return bursts of the wrong length, with RLAST on their last beat.
module tb_memport_axi;
  import ahn_pkg::*;

  localparam longint WATCHDOG_CYCLES = 400000;
  localparam node_t HOME = 8'h50;
  localparam int unsigned REQUESTS = 3000;

  typedef logic [LINE_BYTES*8-1:0] line_data_t;

  logic       clk;
  logic       rst_n;

  // Memory port
  logic       trk_req_valid;
  mem_req_t   trk_req;
  logic       trk_req_ready;
  logic       done_valid;
  mem_done_t  done;
  logic       issue_valid;
  mem_req_t   issue;
  cfg_t       cfg;
  err_event_t port_err;

  logic                 awvalid;
  logic                 awready;
  logic [AXI_WID_W-1:0] awid;
  pa_t                  awaddr;
  logic [          7:0] awlen;
  logic [          2:0] awsize;
  logic [          1:0] awburst;
  logic [          3:0] awcache;
  logic [          2:0] awprot;
  qos_t                 awqos;
  logic                 bvalid;
  logic                 bready;
  logic [AXI_WID_W-1:0] bid;
  logic [          1:0] bresp;
  logic                 arvalid;
  logic                 arready;
  logic [AXI_RID_W-1:0] arid;
  pa_t                  araddr;
  logic [          7:0] arlen;
  logic [          2:0] arsize;
  logic [          1:0] arburst;
  logic [          3:0] arcache;
  logic [          2:0] arprot;
  qos_t                 arqos;
  logic                 rvalid;
  logic                 rready;
  logic [AXI_RID_W-1:0] rid;
  data_t                rdata;
  logic [          1:0] rresp;
  logic                 rlast;
  logic                 wvalid;
  logic                 wready;
  data_t                wdata;
  be_t                  wstrb;
  logic                 wlast;

  // Data buffer
  logic       mem_valid;
  id_t        mem_id;
  logic       mem_beat;
  data_t      mem_data;
  logic       mem_ready;
  logic       alloc_valid;
  alloc_t     alloc;
  logic       rxdat_valid;
  dat_flit_t  rxdat;
  id_mask_t   expect_req;
  logic       send_valid [DB_CLIENTS];
  dat_send_t  send       [DB_CLIENTS];
  logic       send_ready [DB_CLIENTS];
  logic       sent_valid;
  dat_sent_t  sent;
  logic       dat_valid;
  dat_flit_t  dat;
  logic       dat_ready;
  err_event_t db_err;

  ahn_memport_axi dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_home_nid      (HOME),
      .i_trk_req_valid (trk_req_valid),
      .i_trk_req       (trk_req),
      .o_trk_req_ready (trk_req_ready),
      .i_binv_req_valid(1'b0),
      .i_binv_req      ('0),
      .o_binv_req_ready(),
      .o_done_valid    (done_valid),
      .o_done          (done),
      .i_retire_valid  (1'b0),
      .i_retire        ('0),
      .i_found_valid   (1'b0),
      .i_found         ('0),
      .i_waiter_part   ('0),
      .i_waiter_top    ('0),
      .o_debt          (),
      .o_issue_valid   (issue_valid),
      .o_issue         (issue),
      .o_axi_awvalid   (awvalid),
      .i_axi_awready   (awready),
      .o_axi_awid      (awid),
      .o_axi_awaddr    (awaddr),
      .o_axi_awlen     (awlen),
      .o_axi_awsize    (awsize),
      .o_axi_awburst   (awburst),
      .o_axi_awcache   (awcache),
      .o_axi_awprot    (awprot),
      .o_axi_awqos     (awqos),
      .i_axi_bvalid    (bvalid),
      .o_axi_bready    (bready),
      .i_axi_bid       (bid),
      .i_axi_bresp     (bresp),
      .o_axi_arvalid   (arvalid),
      .i_axi_arready   (arready),
      .o_axi_arid      (arid),
      .o_axi_araddr    (araddr),
      .o_axi_arlen     (arlen),
      .o_axi_arsize    (arsize),
      .o_axi_arburst   (arburst),
      .o_axi_arcache   (arcache),
      .o_axi_arprot    (arprot),
      .o_axi_arqos     (arqos),
      .i_axi_rvalid    (rvalid),
      .o_axi_rready    (rready),
      .i_axi_rid       (rid),
      .i_axi_rdata     (rdata),
      .i_axi_rresp     (rresp),
      .i_axi_rlast     (rlast),
      .o_mem_valid     (mem_valid),
      .o_mem_id        (mem_id),
      .o_mem_beat      (mem_beat),
      .o_mem_data      (mem_data),
      .i_mem_ready     (mem_ready),
      .o_send_valid    (send_valid[DB_CLIENT_MEMPORT]),
      .o_send          (send[DB_CLIENT_MEMPORT]),
      .i_send_ready    (send_ready[DB_CLIENT_MEMPORT]),
      .i_cfg           (cfg),
      .o_err           (port_err)
  );

  ahn_databuf #(
      .MEM_PORT(MEM_PORT_AXI)
  ) u_databuf (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_home_nid        (HOME),
      .i_sn_nid          ('0),
      .i_alloc_valid     (alloc_valid),
      .i_alloc           (alloc),
      .i_binv_clear_valid(1'b0),
      .i_binv_clear_id   ('0),
      .i_rxdat_valid     (rxdat_valid),
      .i_rxdat           (rxdat),
      .i_expect_req_data (expect_req),
      .i_expect_snp_data ('0),
      .i_expect_mem_data ('0),
      .i_snp_beat_counted(1'b0),
      .i_mem_valid       (mem_valid),
      .i_mem_id          (mem_id),
      .i_mem_beat        (mem_beat),
      .i_mem_data        (mem_data),
      .o_mem_ready       (mem_ready),
      .i_send_valid      (send_valid),
      .i_send            (send),
      .o_send_ready      (send_ready),
      .o_sent_valid      (sent_valid),
      .o_sent            (sent),
      .o_dat_valid       (dat_valid),
      .o_dat             (dat),
      .i_dat_ready       (dat_ready),
      .o_w_valid         (wvalid),
      .o_w_data          (wdata),
      .o_w_strb          (wstrb),
      .o_w_last          (wlast),
      .i_w_ready         (wready),
      .o_err             (db_err)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  longint cycle;
  int unsigned passed;
  string phase;

  task automatic fail(input string what);
    $fatal(1, "tb_memport_axi: %s, cycle %0d: %s", phase, cycle, what);
  endtask

  task automatic check(input bit ok, input string what);
    if (!ok) fail(what);
    passed++;
  endtask

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog");
  end

  // Requests in flight
  bit         issued_open [NUM_ID];
  bit         issued_sent [NUM_ID];
  line_t      issued_line [NUM_ID];
  qos_t       issued_qos  [NUM_ID];
  mem_req_t   issued_req  [NUM_ID];
  line_data_t written     [NUM_ID];
  logic [LINE_BYTES-1:0] written_mask[NUM_ID];
  int unsigned done_count;
  int unsigned reply_count;
  int unsigned error_count;
  bit          line_busy[line_t];
  line_data_t read_expected[NUM_ID];
  int beats_seen[NUM_ID];
  bit read_cut[NUM_ID];

  // ------------------------------------------------------------------
  // AXI memory model
  // ------------------------------------------------------------------

  line_data_t memory[line_t];
  int unsigned stall_percent;
  int unsigned error_percent;
  int unsigned short_percent;
  int unsigned long_percent;
  int unsigned read_delay;
  int unsigned bad_bursts;
  int unsigned protocol_errors;
  int          burst_beats[$];

  typedef struct {
    id_t   home;
    line_t line;
    int    beats;
    int    beats_left;
    bit    err;
    longint due;
  } read_burst_t;

  typedef struct {
    line_t line;
    int    id;
    bit    err;
    longint due;
  } write_burst_t;

  read_burst_t  reads_by_id [NUM_ID][$];
  read_burst_t  read_active [$];
  write_burst_t w_order     [$];
  int           w_beats;
  line_data_t   w_line;
  logic [LINE_BYTES-1:0] w_mask;
  write_burst_t b_pending   [32][$];
  int unsigned  outstanding;
  int unsigned  most_outstanding;

  function automatic line_data_t pattern(input line_t line);
    line_data_t value;
    for (int word = 0; word < LINE_BYTES / 4; word++) value[word*32+:32] = 32'(line) * 32'h9e37 + word;
    return value;
  endfunction

  function automatic line_data_t read_memory(input line_t line);
    return memory.exists(line) ? memory[line] : pattern(line);
  endfunction

  // Address channels
  always @(posedge clk) begin
    if (rst_n) begin
      if (arvalid && arready) begin
        read_burst_t burst;
        check(araddr[LINE_OFFSET_W-1:0] == '0 && arlen == 8'd1 && arsize == 3'd5 && arburst == 2'b01 &&
              arcache == 4'b0011 && arprot == 3'b000, "AR attributes");
        burst.line = araddr[PA_W-1:LINE_OFFSET_W];
        burst.err = ($urandom_range(0, 99) < error_percent);
        burst.due = cycle + read_delay + $urandom_range(2, 40);

        // Burst length, from the directed list first. A short burst ends the
        // read with an error, and a long one still delivers its first two beats.
        if (burst_beats.size() != 0) begin
          burst.beats = burst_beats.pop_front();
        end else begin
          int shape;
          shape = $urandom_range(0, 99);
          if (shape < short_percent) burst.beats = 1;
          else if (shape < short_percent + long_percent) burst.beats = $urandom_range(3, 4);
          else burst.beats = 2;
        end
        burst.beats_left = burst.beats;
        if (burst.beats != 2) bad_bursts++;
        burst.home = id_t'(0);
        // The home ID behind the AXI ID is found from the issue log
        begin
          bit found;
          found = 1'b0;
          for (int id = 0; id < NUM_ID; id++) begin
            if (id % 64 == int'(arid) && issued_line[id] == burst.line && issued_open[id] && !issued_sent[id]) begin
              burst.home = id_t'(id);
              issued_sent[id] = 1'b1;
              found = 1'b1;
              break;
            end
          end
          if (!found) fail($sformatf("AR on ID %0d for line %h that was not issued", arid, burst.line));
          check(arqos == issued_qos[burst.home], "ARQOS is the request QoS");
          read_cut[burst.home] = (burst.beats == 1);
        end
        reads_by_id[int'(arid)].push_back(burst);
        outstanding++;
      end
      if (awvalid && awready) begin
        write_burst_t burst;
        check(awaddr[LINE_OFFSET_W-1:0] == '0 && awlen == 8'd1 && awsize == 3'd5 && awburst == 2'b01 &&
              awcache == 4'b0011 && awprot == 3'b000, "AW attributes");
        burst.line = awaddr[PA_W-1:LINE_OFFSET_W];
        burst.id = int'(awid);
        burst.err = ($urandom_range(0, 99) < error_percent);
        burst.due = 0;
        w_order.push_back(burst);
        outstanding++;
      end
      if (outstanding > most_outstanding) most_outstanding = outstanding;
    end
  end

  // W bursts pair with AW bursts in order. A W burst may come before its
  // AW, as AXI allows.
  typedef struct {
    line_data_t data;
    logic [LINE_BYTES-1:0] mask;
  } w_data_t;
  w_data_t w_data_queue[$];

  always @(posedge clk) begin
    if (rst_n && wvalid && wready) begin
      for (int index = 0; index < BE_W; index++) begin
        if (wstrb[index]) w_line[(w_beats*BE_W+index)*8+:8] = wdata[index*8+:8];
      end
      w_mask[w_beats*BE_W+:BE_W] = wstrb;
      check(wlast == (w_beats == 1), "WLAST on the second beat only");
      w_beats++;
      if (w_beats == 2) begin
        w_data_queue.push_back('{data: w_line, mask: w_mask});
        w_beats = 0;
        w_mask = '0;
      end
    end
  end

  always @(negedge clk) begin
    while (w_order.size() != 0 && w_data_queue.size() != 0) begin
      write_burst_t burst;
      w_data_t w_data;
      line_data_t old_value;
      burst = w_order.pop_front();
      w_data = w_data_queue.pop_front();
      old_value = read_memory(burst.line);
      for (int index = 0; index < LINE_BYTES; index++) begin
        if (w_data.mask[index]) old_value[index*8+:8] = w_data.data[index*8+:8];
      end
      if (!burst.err) memory[burst.line] = old_value;
      burst.due = cycle + $urandom_range(1, 30);
      b_pending[burst.id].push_back(burst);
    end
  end

  // R: pick a ready burst of any ID, oldest of that ID first, and send one
  // beat of it, so bursts of different IDs interleave.
  int r_pick;
  always @(posedge clk) begin
    if (!rst_n) begin
      rvalid <= 1'b0;
    end else begin
      if (rvalid && rready) begin
        read_active[r_pick].beats_left--;
        if (read_active[r_pick].beats_left == 0) begin
          read_active.delete(r_pick);
          outstanding--;
        end
      end
      if (!rvalid || rready) begin
        // Move the oldest burst of each ID in when it is due
        for (int id = 0; id < 64; id++) begin
          if (reads_by_id[id].size() != 0 && reads_by_id[id][0].due <= cycle) begin
            bit busy;
            busy = 1'b0;
            foreach (read_active[index]) if (read_active[index].home % 64 == id) busy = 1'b1;
            if (!busy) read_active.push_back(reads_by_id[id].pop_front());
          end
        end
        rvalid <= 1'b0;
        if (read_active.size() != 0 && $urandom_range(0, 99) >= stall_percent) begin
          line_data_t value;
          int beat;
          r_pick = $urandom_range(0, read_active.size() - 1);
          value = read_memory(read_active[r_pick].line);
          beat = read_active[r_pick].beats - read_active[r_pick].beats_left;
          rvalid <= 1'b1;
          rid <= AXI_RID_W'(read_active[r_pick].home);
          // Beats past the line carry the other half inverted
          if (beat < 2) rdata <= value[beat*DATA_W+:DATA_W];
          else rdata <= ~value[(beat%2)*DATA_W+:DATA_W];
          rresp <= read_active[r_pick].err ? 2'b10 : 2'b00;
          rlast <= (read_active[r_pick].beats_left == 1);
        end
      end
    end
  end

  // B: per ID in order, IDs in any order
  always @(posedge clk) begin
    if (!rst_n) begin
      bvalid <= 1'b0;
    end else begin
      if (bvalid && bready) begin
        void'(b_pending[int'(bid)].pop_front());
        outstanding--;
      end
      if (!bvalid || bready) begin
        int candidates[$];
        candidates.delete();
        bvalid <= 1'b0;
        for (int id = 0; id < 32; id++) begin
          if (b_pending[id].size() != 0 && b_pending[id][0].due <= cycle) candidates.push_back(id);
        end
        if (candidates.size() != 0 && $urandom_range(0, 99) >= stall_percent) begin
          int choice;
          choice = candidates[$urandom_range(0, candidates.size() - 1)];
          bvalid <= 1'b1;
          bid <= AXI_WID_W'(choice);
          bresp <= b_pending[choice][0].err ? 2'b10 : 2'b00;
        end
      end
    end
  end

  bit aw_waits_for_w;
  always @(posedge clk) begin
    arready <= ($urandom_range(0, 99) >= stall_percent);
    awready <= ($urandom_range(0, 99) >= stall_percent) && (!aw_waits_for_w || wvalid || w_data_queue.size() != 0);
    wready <= ($urandom_range(0, 99) >= stall_percent);
    dat_ready <= ($urandom_range(0, 99) >= stall_percent);
  end

  // ------------------------------------------------------------------
  // Requests and their checks
  // ------------------------------------------------------------------


  // Done pulses: home reads and writes. Reads are checked through a send
  // of the buffer line to TXDAT.
  dat_send_t check_sends[$];
  always @(posedge clk) begin
    if (rst_n && done_valid) begin
      mem_req_t request;
      if (!issued_open[done.id]) fail($sformatf("done for idle ID %0d", done.id));
      request = issued_req[done.id];
      check(done.op == request.op && request.op != MEM_READ_DMT, "done operation");
      if (request.op == MEM_READ_HOME) begin
        dat_send_t probe;
        probe = '0;
        probe.id = done.id;
        probe.tgt_id = 8'h77;
        probe.txn_id = txn_t'(32'h900 + done.id);
        probe.opcode = DAT_COMP_DATA;
        probe.resp_err = done.err ? RESPERR_DERR : RESPERR_OK;
        probe.dbid = txn_t'(done.id);
        probe.be_sel = DAT_BE_ALL;
        check_sends.push_back(probe);
      end else begin
        line_data_t want;
        line_data_t seen;
        seen = read_memory(request.line);
        want = written[done.id];
        if (!done.err) begin
          // Bytes the requester did not write keep their old value
          for (int index = 0; index < LINE_BYTES; index++) begin
            if (!written_mask[done.id][index]) want[index*8+:8] = read_expected[done.id][index*8+:8];
            if (seen[index*8+:8] != want[index*8+:8]) begin
              fail($sformatf("line %h byte %0d after write: memory %02h, expected %02h", request.line,
                             index, seen[index*8+:8], want[index*8+:8]));
            end
          end
          passed++;
        end
        issued_open[done.id] = 1'b0;
        line_busy.delete(request.line);
        done_count++;
      end
    end
  end

  // Probe sends from the tracker client
  always @(posedge clk) begin
    if (!rst_n) begin
      send_valid[DB_CLIENT_TRACKER] <= 1'b0;
    end else begin
      if (send_valid[DB_CLIENT_TRACKER] && send_ready[DB_CLIENT_TRACKER]) begin
        void'(check_sends.pop_front());
      end
      if (check_sends.size() != 0) begin
        send_valid[DB_CLIENT_TRACKER] <= 1'b1;
        send[DB_CLIENT_TRACKER] <= check_sends[0];
      end else begin
        send_valid[DB_CLIENT_TRACKER] <= 1'b0;
      end
    end
  end

  // TXDAT beats: probe sends of home reads and direct replies. Both carry
  // the memory line as it was when the read was issued.
  always @(posedge clk) begin
    if (rst_n && dat_valid && dat_ready) begin
      id_t id;
      mem_req_t request;
      id = id_t'(dat.dbid);
      if (!issued_open[id]) fail($sformatf("TXDAT for idle ID %0d", id));
      request = issued_req[id];
      check(dat.opcode == DAT_COMP_DATA && dat.be == '1 && dat.data_id == dataid_t'(beats_seen[id]),
            "CompData beat shape");
      if (read_cut[id]) begin
        check(dat.resp_err == RESPERR_DERR, "a burst cut short by RLAST answers with DERR");
      end
      if (dat.resp_err == RESPERR_OK) begin
        check(dat.data == read_expected[id][beats_seen[id]*DATA_W+:DATA_W],
              $sformatf("read data of line %h beat %0d", request.line, beats_seen[id]));
      end
      if (request.op == MEM_READ_DMT) begin
        check(dat.tgt_id == request.return_nid && dat.txn_id == request.return_txn_id &&
              dat.resp == request.return_resp && dat.home_nid == HOME && dat.qos == request.qos,
              "direct reply fields");
      end
      beats_seen[id]++;
      if (beats_seen[id] == 2) begin
        beats_seen[id] = 0;
        issued_open[id] = 1'b0;
        line_busy.delete(request.line);
        if (request.op == MEM_READ_DMT) reply_count++;
        else done_count++;
      end
    end
  end

  // Error events
  always @(posedge clk) begin
    if (rst_n && port_err.valid) begin
      if (port_err.code == ERR_UNEXPECTED_DAT) begin
        protocol_errors++;
      end else begin
        check(port_err.code inside {ERR_MEM_READ, ERR_MEM_WRITE}, $sformatf("error code %0d", port_err.code));
        error_count++;
      end
    end
    if (rst_n && db_err.valid) fail($sformatf("data buffer error %0d", db_err.code));
  end

  // Issue log for the AR check, and the slot limit
  always @(posedge clk) begin
    if (rst_n && issue_valid) begin
      check(issued_open[issue.id] && !issued_sent[issue.id], "issue of a pushed request");
      if (issue.op inside {MEM_WRITE_FULL, MEM_WRITE_PTL}) issued_sent[issue.id] = 1'b1;
      else issued_sent[issue.id] = 1'b0;
      read_expected[issue.id] = read_memory(issue.line);
    end
  end

  task automatic step(input int count = 1);
    repeat (count) @(posedge clk);
  endtask

  // Writes put requester data into the buffer line first
  task automatic fill_line(input id_t id, input bit partial);
    alloc_valid <= 1'b1;
    alloc <= '0;
    alloc.id <= id;
    alloc.src_id <= 8'h20;
    step();
    alloc_valid <= 1'b0;
    expect_req[id] <= 1'b1;
    written_mask[id] = '0;
    for (int beat = 0; beat < BEATS; beat++) begin
      dat_flit_t flit;
      flit = '0;
      flit.src_id = 8'h20;
      flit.txn_id = txn_t'(id);
      flit.opcode = DAT_NON_COPY_BACK_WR_DATA;
      flit.data_id = dataid_t'(beat);
      flit.be = partial ? be_t'({$urandom(), $urandom()}) : '1;
      for (int word = 0; word < DATA_W / 32; word++) flit.data[word*32+:32] = $urandom();
      for (int index = 0; index < BE_W; index++) begin
        if (flit.be[index]) begin
          written[id][(beat*BE_W+index)*8+:8] = flit.data[index*8+:8];
          written_mask[id][beat*BE_W+index] = 1'b1;
        end
      end
      rxdat_valid <= 1'b1;
      rxdat <= flit;
      step();
    end
    rxdat_valid <= 1'b0;
    expect_req[id] <= 1'b0;
    step(3);
  endtask

  task automatic push_request(input mem_req_t request);
    issued_open[request.id] = 1'b1;
    issued_sent[request.id] = 1'b0;
    issued_line[request.id] = request.line;
    issued_qos[request.id] = request.qos;
    issued_req[request.id] = request;
    line_busy[request.line] = 1'b1;
    trk_req_valid <= 1'b1;
    trk_req <= request;
    do @(posedge clk); while (!trk_req_ready);
    trk_req_valid <= 1'b0;
    step();
  endtask

  task automatic random_requests(input int count);
    for (int index = 0; index < count; index++) begin
      mem_req_t request;
      int id;
      int tries;
      tries = 0;
      do begin
        id = $urandom_range(0, NUM_ID - 1);
        if (++tries > 1000) begin
          step();
          tries = 0;
        end
      end while (issued_open[id]);
      request = '0;
      request.id = id_t'(id);
      request.op = mem_op_e'($urandom_range(0, 3));
      do request.line = line_t'($urandom_range(0, 255));
      while (line_busy.exists(request.line));
      request.part_id = part_t'($urandom_range(0, 15));
      request.qos = qos_t'($urandom_range(0, 15));
      request.return_nid = node_t'($urandom_range(0, 31));
      request.return_txn_id = txn_t'($urandom());
      request.return_resp = RESP_SC;
      if (request.op inside {MEM_WRITE_FULL, MEM_WRITE_PTL}) begin
        fill_line(request.id, request.op == MEM_WRITE_PTL);
      end else begin
        alloc_valid <= 1'b1;
        alloc <= '0;
        alloc.id <= request.id;
        step();
        alloc_valid <= 1'b0;
      end
      push_request(request);
    end
  endtask

  task automatic directed_read(input id_t id, input line_t line, input mem_op_e op);
    mem_req_t request;
    request = '0;
    request.id = id;
    request.op = op;
    request.line = line;
    request.qos = qos_t'(4);
    request.return_nid = node_t'(8'h12);
    request.return_txn_id = txn_t'(32'h400 + id);
    request.return_resp = RESP_SC;
    alloc_valid <= 1'b1;
    alloc <= '0;
    alloc.id <= id;
    step();
    alloc_valid <= 1'b0;
    push_request(request);
  endtask

  task automatic wait_idle(input int limit);
    int waited;
    waited = 0;
    while (1) begin
      bit open;
      open = 1'b0;
      for (int id = 0; id < NUM_ID; id++) open |= issued_open[id];
      if (!open) break;
      step();
      if (++waited > limit) fail("requests never finished");
    end
  endtask

  initial begin
    cycle = 0;
    passed = 0;
    phase = "reset";
    rst_n = 1'b0;
    trk_req_valid = 1'b0;
    trk_req = '0;
    alloc_valid = 1'b0;
    alloc = '0;
    rxdat_valid = 1'b0;
    rxdat = '0;
    expect_req = '0;
    for (int client = 0; client < DB_CLIENTS; client++) begin
      if (client != DB_CLIENT_MEMPORT) begin
        send_valid[client] = 1'b0;
        send[client] = '0;
      end
    end
    cfg = '0;
    cfg.mem_slots = 7'd96;
    for (int p = 0; p < NUM_PART; p++) begin
      cfg.bucket_max_rate[p] = 16'hffff;
      cfg.bucket_min_depth[p] = 8'hff;
      cfg.bucket_max_depth[p] = 8'hff;
    end
    stall_percent = 0;
    error_percent = 0;
    short_percent = 0;
    long_percent = 0;
    read_delay = 0;
    bad_bursts = 0;
    protocol_errors = 0;
    aw_waits_for_w = 1'b0;
    w_beats = 0;
    w_mask = '0;
    outstanding = 0;
    most_outstanding = 0;
    step(4);
    check(!arvalid && !awvalid && !wvalid && !rready && !bready, "AXI quiet in reset");
    rst_n <= 1'b1;
    step(2);

    phase = "no_stall";
    random_requests(REQUESTS / 4);
    wait_idle(5000);

    phase = "stalls_and_reorder";
    stall_percent = 40;
    random_requests(REQUESTS / 4);
    wait_idle(20000);

    // Some subordinates raise AWREADY only once WVALID is high
    phase = "aw_waits_for_w";
    aw_waits_for_w = 1'b1;
    random_requests(REQUESTS / 8);
    wait_idle(20000);
    aw_waits_for_w = 1'b0;

    phase = "slot_limit";
    cfg.mem_slots <= 7'd3;
    most_outstanding = 0;
    random_requests(REQUESTS / 4);
    wait_idle(40000);
    check(most_outstanding <= 3, $sformatf("%0d outstanding with 3 slots", most_outstanding));

    phase = "errors";
    cfg.mem_slots <= 7'd96;
    error_percent = 20;
    random_requests(REQUESTS / 4);
    wait_idle(20000);
    check(error_count > 0, "memory errors were logged");
    check(protocol_errors == 0, "no unexpected read data while bursts have two beats");

    // Pairs of reads on one ARID, all ARs out before the first beat. A long
    // burst must not pass its extra beats to the next read of its ARID, and a
    // short one must not take that read's first beat.
    phase = "rlast_directed";
    error_percent = 0;
    read_delay = 60;
    burst_beats = '{3, 2, 1, 2, 4, 2};
    directed_read(id_t'(5), line_t'(16'h1005), MEM_READ_HOME);
    directed_read(id_t'(69), line_t'(16'h1045), MEM_READ_HOME);
    directed_read(id_t'(6), line_t'(16'h1006), MEM_READ_HOME);
    directed_read(id_t'(70), line_t'(16'h1046), MEM_READ_DMT);
    directed_read(id_t'(7), line_t'(16'h1007), MEM_READ_DMT);
    directed_read(id_t'(71), line_t'(16'h1047), MEM_READ_DMT);
    wait_idle(5000);
    check(burst_beats.size() == 0, "every directed burst was used");
    check(protocol_errors == bad_bursts, $sformatf("%0d RLAST errors logged for %0d bad bursts", protocol_errors,
                                                   bad_bursts));

    phase = "rlast_random";
    read_delay = 0;
    stall_percent = 40;
    short_percent = 10;
    long_percent = 10;
    random_requests(REQUESTS / 4);
    wait_idle(20000);
    check(protocol_errors == bad_bursts, $sformatf("%0d RLAST errors logged for %0d bad bursts", protocol_errors,
                                                   bad_bursts));

    $display("tb_memport_axi: %0d lines through the port, %0d direct replies, %0d errors, %0d bursts of the wrong length",
             done_count, reply_count, error_count, bad_bursts);
    $display("tb_memport_axi: %0d passed, 0 failed", passed);
    $finish;
  end

endmodule

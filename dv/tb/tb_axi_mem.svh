// AXI4 memory subordinate with its manager-rule checks
class tb_axi_mem;
  line_data_t mem[line_t];

  // Read: address handshake to the first beat. Write: last W beat to the response.
  int read_lat_min = 150;
  int read_lat_max = 150;
  int write_lat_min = 20;
  int write_lat_max = 60;

  // Hold W ready low for as long as a test wants
  bit hold_w;

  // Percent of cycles in which each ready is held low
  int stall_percent = 10;

  // Percent of cycles in which a burst waiting for its second beat lets another burst's beat pass
  int interleave_percent = 20;

  // Percent of write addresses held until their first W beat has been taken
  int aw_after_w_percent = 20;

  // Bandwidth cap in lines per cycle; zero means none
  real bw_cap = 0.0;
  real next_slot;

  // Random errors, percent per read beat and per write response
  int read_err_percent = 0;
  int write_err_percent = 0;

  // Error code used for injected errors: 0 picks SLVERR or DECERR at random
  logic [1:0] err_code = 2'b00;

  // Directed errors on the next read (beat mask) or the next write response of a line
  logic [1:0] read_err_beats[line_t];
  bit write_err_lines[line_t];

  // Requests seen per line, for the monitor tests
  int reads_of[line_t];
  int writes_of[line_t];
  longint reads;
  longint writes;
  longint last_move;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam logic [2:0] SIZE_32B = 3'd5;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_NORMAL_BUFFERABLE = 4'b0011;

  typedef struct {
    longint due;
    logic [AXI_RID_W-1:0] id;
    line_t line;
    logic [1:0] resp[2];
    int beat;
  } read_t;
  read_t reads_q[$];
  longint read_due[1 << AXI_RID_W];
  int shown;

  typedef struct {
    logic [AXI_WID_W-1:0] id;
    line_t line;
    int beats;
    logic [1:0] resp;
  } aw_t;
  aw_t aw_q[$];

  // W beats may be taken before their write address
  typedef struct {
    data_t data;
    be_t strb;
    logic last;
  } w_t;
  w_t w_q[$];
  bit aw_wait_for_w;

  typedef struct {
    longint due;
    logic [AXI_WID_W-1:0] id;
    line_t line;
    logic [1:0] resp;
  } b_t;
  b_t b_q[$];
  longint b_due[1 << AXI_WID_W];

  // Lines with a read or a write outstanding
  int line_reading[line_t];
  int line_writing[line_t];

  // What we drive this cycle, and what the home drove last cycle
  axi_in_t drive;
  axi_out_t last_out;
  bit ar_waiting;
  bit aw_waiting;
  bit w_waiting;

  function void reset();
    mem.delete();
    reads_q.delete();
    aw_q.delete();
    w_q.delete();
    b_q.delete();
    read_err_beats.delete();
    write_err_lines.delete();
    line_reading.delete();
    line_writing.delete();
    reads_of.delete();
    writes_of.delete();
    reads = 0;
    writes = 0;
    foreach (read_due[i]) read_due[i] = 0;
    foreach (b_due[i]) b_due[i] = 0;
    shown = 0;
    next_slot = 0;
    drive = '0;
    last_out = '0;
    ar_waiting = 0;
    aw_waiting = 0;
    w_waiting = 0;
    aw_wait_for_w = 0;
    last_move = tb_ctx::cycle;
  endfunction

  function bit idle();
    return reads_q.size() == 0 && aw_q.size() == 0 && w_q.size() == 0 && b_q.size() == 0;
  endfunction

  function void fail_write_response(line_t line);
    write_err_lines[line] = 1'b1;
  endfunction

  function line_data_t read_line(line_t line);
    bit [255:0] d0, d1;
    if (mem.exists(line)) return mem[line];
    cm_mem_pattern(longint'(line), d0, d1);
    return {d1, d0};
  endfunction

  function logic [1:0] error_code();
    if (err_code != RESP_OKAY) return err_code;
    return tb_rng::chance(50) ? RESP_SLVERR : RESP_DECERR;
  endfunction

  // Start of service under the bandwidth cap
  function longint slot();
    real now = real'(tb_ctx::cycle);
    real start;
    if (bw_cap <= 0.0) return tb_ctx::cycle;
    start = next_slot > now ? next_slot : now;
    next_slot = start + 1.0 / bw_cap;
    return longint'(start);
  endfunction

  // Responses of one ID keep their order; different IDs pass each other freely
  function longint due(longint last, int lat_min, int lat_max);
    longint t = slot() + tb_rng::range(lat_min, lat_max);
    return t > last ? t : last + 1;
  endfunction

  // In MESH every AXI output is zero; in AXI every valid and ready is low in reset
  function void check_idle_outputs(axi_out_t o, bit mesh_build, bit in_reset);
    if (mesh_build)
      `TB_CHECK("AXI outputs in the MESH build", 0, |o)
    else if (in_reset)
      `TB_ASSERT("AXI valid and ready low while reset is asserted",
                 !o.arvalid && !o.awvalid && !o.wvalid && !o.rready && !o.bready)
  endfunction

  function void check_address(string ch, pa_t addr, logic [7:0] len, logic [2:0] size, logic [1:0] burst,
                              logic [3:0] cache, logic [2:0] prot);
    `TB_CHECK({ch, " address is line aligned"}, 0, addr[LINE_OFFSET_W-1:0])
    `TB_CHECK({ch, $sformatf(" address 0x%0h is in slice", addr)}, SLICE_ID, addr[SLICE_LSB+:SLICE_W])
    `TB_CHECK({ch, "LEN (two beats)"}, 1, len)
    `TB_CHECK({ch, "SIZE (32 bytes)"}, SIZE_32B, size)
    `TB_CHECK({ch, "BURST (INCR)"}, BURST_INCR, burst)
    `TB_CHECK({ch, "CACHE"}, CACHE_NORMAL_BUFFERABLE, cache)
    `TB_CHECK({ch, "PROT"}, 0, prot)
  endfunction

  // A valid without ready must hold and keep its payload
  function void check_held(axi_out_t o);
    if (ar_waiting) begin
      `TB_ASSERT("ARVALID dropped before ARREADY", o.arvalid)
      `TB_ASSERT("AR payload changed while waiting for ARREADY",
                 o.arid == last_out.arid && o.araddr == last_out.araddr && o.arlen == last_out.arlen &&
                 o.arsize == last_out.arsize && o.arburst == last_out.arburst && o.arcache == last_out.arcache &&
                 o.arprot == last_out.arprot && o.arqos == last_out.arqos)
    end
    if (aw_waiting) begin
      `TB_ASSERT("AWVALID dropped before AWREADY", o.awvalid)
      `TB_ASSERT("AW payload changed while waiting for AWREADY",
                 o.awid == last_out.awid && o.awaddr == last_out.awaddr && o.awlen == last_out.awlen &&
                 o.awsize == last_out.awsize && o.awburst == last_out.awburst && o.awcache == last_out.awcache &&
                 o.awprot == last_out.awprot && o.awqos == last_out.awqos)
    end
    if (w_waiting) begin
      `TB_ASSERT("WVALID dropped before WREADY", o.wvalid)
      `TB_ASSERT("W payload changed while waiting for WREADY",
                 o.wdata == last_out.wdata && o.wstrb == last_out.wstrb && o.wlast == last_out.wlast)
    end
  endfunction

  function void take_ar(axi_out_t o);
    read_t r;
    line_t line = pa_line(o.araddr);
    int e_qos;
    check_address("AR", o.araddr, o.arlen, o.arsize, o.arburst, o.arcache, o.arprot);
    `TB_ASSERT($sformatf("AXI read of line 0x%0h while a write of it is outstanding", line),
               !line_writing.exists(line))
    tb_ctx::model(cm_axi_ar(int'(o.arid), longint'(o.araddr), e_qos));
    if (e_qos >= 0) `TB_CHECK($sformatf("ARQOS of line 0x%0h", line), e_qos, o.arqos)
    r.id = o.arid;
    r.line = line;
    r.due = due(read_due[o.arid], read_lat_min, read_lat_max);
    read_due[o.arid] = r.due;
    for (int b = 0; b < 2; b++) begin
      r.resp[b] = RESP_OKAY;
      if (read_err_percent > 0 && tb_rng::chance(read_err_percent)) r.resp[b] = error_code();
    end
    if (read_err_beats.exists(line)) begin
      for (int b = 0; b < 2; b++) if (read_err_beats[line][b]) r.resp[b] = error_code();
      read_err_beats.delete(line);
    end
    // Bursts keep their due order; one already started or shown is never passed by a new one
    r.beat = 0;
    begin
      int i = reads_q.size();
      while (i > 0 && reads_q[i-1].due > r.due && reads_q[i-1].beat == 0 && !(drive.rvalid && i - 1 == shown)) i--;
      reads_q.insert(i, r);
    end
    line_reading[line] = line_reading.exists(line) ? line_reading[line] + 1 : 1;
    reads_of[line] = reads_of.exists(line) ? reads_of[line] + 1 : 1;
    reads++;
  endfunction

  function void take_aw(axi_out_t o);
    aw_t a;
    line_t line = pa_line(o.awaddr);
    int e_qos;
    check_address("AW", o.awaddr, o.awlen, o.awsize, o.awburst, o.awcache, o.awprot);
    `TB_ASSERT($sformatf("AXI write of line 0x%0h while a read of it is outstanding", line),
               !line_reading.exists(line))
    tb_ctx::model(cm_axi_aw(int'(o.awid), longint'(o.awaddr), e_qos));
    if (e_qos >= 0) `TB_CHECK($sformatf("AWQOS of line 0x%0h", line), e_qos, o.awqos)
    a.id = o.awid;
    a.line = line;
    a.beats = 0;
    a.resp = RESP_OKAY;
    if (write_err_percent > 0 && tb_rng::chance(write_err_percent)) a.resp = error_code();
    if (write_err_lines.exists(line)) begin
      a.resp = error_code();
      write_err_lines.delete(line);
    end
    aw_q.push_back(a);
    line_writing[line] = line_writing.exists(line) ? line_writing[line] + 1 : 1;
    writes_of[line] = writes_of.exists(line) ? writes_of[line] + 1 : 1;
    writes++;
  endfunction

  // W bursts follow AW order, so each beat belongs to the oldest write address whose data is not complete
  function void match_w();
    while (aw_q.size() && w_q.size()) begin
      w_t w = w_q.pop_front();
      line_t line = aw_q[0].line;
      line_data_t d;
      bit [31:0] e_strb;
      bit [255:0] e_data;
      tb_ctx::model(cm_axi_w(longint'(line), aw_q[0].beats, w.data, e_strb, e_data));
      `TB_CHECK($sformatf("WSTRB of beat %0d of line 0x%0h", aw_q[0].beats, line), e_strb, w.strb)
      for (int b = 0; b < 32; b++)
        if (w.strb[b])
          `TB_CHECK($sformatf("WDATA byte %0d of beat %0d of line 0x%0h", b, aw_q[0].beats, line), e_data[b*8+:8],
                    w.data[b*8+:8])
      `TB_CHECK($sformatf("WLAST of beat %0d of line 0x%0h", aw_q[0].beats, line), aw_q[0].beats == 1, w.last)
      d = read_line(line);
      for (int b = 0; b < 32; b++)
        if (w.strb[b]) d[aw_q[0].beats*256+b*8+:8] = w.data[b*8+:8];
      mem[line] = d;
      aw_q[0].beats++;
      if (aw_q[0].beats == 2) begin
        aw_t a = aw_q.pop_front();
        b_t b;
        b.id = a.id;
        b.line = a.line;
        b.resp = a.resp;
        b.due = due(b_due[a.id], write_lat_min, write_lat_max);
        b_due[a.id] = b.due;
        begin
          int i = b_q.size();
          int first = drive.bvalid ? 1 : 0;
          while (i > first && b_q[i-1].due > b.due) i--;
          b_q.insert(i, b);
        end
      end
    end
  endfunction

  function void take_w(axi_out_t o);
    w_t w;
    w.data = o.wdata;
    w.strb = o.wstrb;
    w.last = o.wlast;
    w_q.push_back(w);
  endfunction

  function void release_line(ref int outstanding[line_t], input line_t line);
    if (--outstanding[line] == 0) outstanding.delete(line);
  endfunction

  function void step(axi_out_t o, output axi_in_t i);
    check_held(o);

    // Handshakes of the cycle that just ended; AW before W so a same-cycle pair is legal
    if (o.arvalid && drive.arready) begin
      take_ar(o);
      last_move = tb_ctx::cycle;
    end
    if (o.awvalid && drive.awready) begin
      take_aw(o);
      last_move = tb_ctx::cycle;
    end
    if (o.wvalid && drive.wready) begin
      take_w(o);
      last_move = tb_ctx::cycle;
    end
    match_w();
    if (drive.rvalid && o.rready) begin
      read_t r = reads_q[shown];
      tb_ctx::model(cm_axi_r(longint'(r.line), r.beat, r.resp[r.beat] != RESP_OKAY));
      last_move = tb_ctx::cycle;
      if (r.beat == 1) begin
        reads_q.delete(shown);
        release_line(line_reading, r.line);
      end else begin
        reads_q[shown].beat = 1;
      end
    end
    if (drive.bvalid && o.bready) begin
      b_t b = b_q.pop_front();
      tb_ctx::model(cm_axi_b(longint'(b.line), b.resp != RESP_OKAY));
      release_line(line_writing, b.line);
      last_move = tb_ctx::cycle;
    end
    ar_waiting = o.arvalid && !drive.arready;
    aw_waiting = o.awvalid && !drive.awready;
    w_waiting = o.wvalid && !drive.wready;
    last_out = o;

    // Next cycle: beat 1 follows beat 0 of the same burst, and a shown beat stays until taken
    i = '0;
    i.arready = !tb_rng::chance(stall_percent);
    if (!aw_waiting) aw_wait_for_w = tb_rng::chance(aw_after_w_percent);
    i.awready = !tb_rng::chance(stall_percent) && !(aw_wait_for_w && w_q.size() == 0);
    i.wready = !hold_w && !tb_rng::chance(stall_percent);
    // A shown beat stays until taken. Otherwise the oldest due burst of each ID may go, and a
    // burst halfway through usually finishes first but may let another burst's beat pass.
    begin
      int pick = -1;
      if (drive.rvalid && !o.rready) begin
        pick = shown;
      end else begin
        bit seen[1 << AXI_RID_W];
        foreach (reads_q[j]) begin
          bit due_now = !seen[reads_q[j].id] && (reads_q[j].beat == 1 || reads_q[j].due <= tb_ctx::cycle);
          seen[reads_q[j].id] = 1'b1;
          if (!due_now) continue;
          if (pick < 0) begin
            pick = j;
            if (reads_q[j].beat == 0) break;
          end else if (reads_q[j].beat == 0) begin
            if (tb_rng::chance(interleave_percent)) pick = j;
            break;
          end
        end
      end
      if (pick >= 0) begin
        line_data_t d = read_line(reads_q[pick].line);
        int beat = reads_q[pick].beat;
        shown = pick;
        i.rvalid = 1'b1;
        i.rid = reads_q[pick].id;
        i.rdata = d[beat*256+:256];
        i.rresp = reads_q[pick].resp[beat];
        i.rlast = beat == 1;
      end
    end
    if (b_q.size() && ((drive.bvalid && !o.bready) || (b_q[0].due <= tb_ctx::cycle))) begin
      i.bvalid = 1'b1;
      i.bid = b_q[0].id;
      i.bresp = b_q[0].resp;
    end
    drive = i;
  endfunction
endclass

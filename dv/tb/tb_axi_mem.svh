// AXI4 memory with per-ID ordering, variable latency and per-beat errors
class tb_axi_mem;
  line_data_t mem[line_t];
  int lat_min = 100;
  int lat_max = 200;
  int err_percent = 0;
  bit decerr = 0;

  typedef struct packed {
    longint t;
    logic [AXI_RID_W-1:0] id;
    pa_t addr;
  } rd_t;
  rd_t reads[$];
  longint r_last[1 << AXI_RID_W];
  int r_beat;
  bit r_shown;
  axi_in_t r_cur;

  typedef struct packed {
    logic [AXI_WID_W-1:0] id;
    pa_t addr;
    int beats;
  } aw_t;
  aw_t aws[$];

  typedef struct packed {
    longint t;
    logic [AXI_WID_W-1:0] id;
    logic [1:0] resp;
  } wr_t;
  wr_t bs[$];
  longint b_last[1 << AXI_WID_W];
  bit b_shown;

  function void reset();
    mem.delete();
    reads.delete();
    aws.delete();
    bs.delete();
    r_beat = 0;
    b_shown = 0;
    r_shown = 0;
    foreach (r_last[i]) r_last[i] = 0;
    foreach (b_last[i]) b_last[i] = 0;
  endfunction

  function bit idle();
    return reads.size() == 0 && aws.size() == 0 && bs.size() == 0;
  endfunction

  function line_data_t read_line(line_t line);
    bit [255:0] d0, d1;
    if (mem.exists(line)) return mem[line];
    cm_mem_pattern(longint'(line), d0, d1);
    return {d1, d0};
  endfunction

  function logic [1:0] beat_resp();
    if (err_percent > 0 && tb_rng::chance(err_percent)) return decerr ? 2'b11 : 2'b10;
    return 2'b00;
  endfunction

  // Responses of one ID never pass each other, so each is due no earlier than the last
  function longint due(longint last);
    longint t = tb_ctx::cycle + tb_rng::range(lat_min, lat_max);
    return t > last ? t : last + 1;
  endfunction

  function void insert_read(rd_t r);
    int i = reads.size();
    while (i > 0 && reads[i-1].t > r.t) i--;
    reads.insert(i, r);
  endfunction

  function void insert_b(wr_t b);
    int i = bs.size();
    while (i > 0 && bs[i-1].t > b.t) i--;
    bs.insert(i, b);
  endfunction

  function void step(axi_out_t o, output axi_in_t i);
    i = '0;
    i.awready = 1'b1;
    i.wready = 1'b1;
    i.arready = 1'b1;

    if (o.arvalid) begin
      rd_t r;
      `TB_CHECK("AXI ARLEN", 1, o.arlen)
      r.id = o.arid;
      r.addr = o.araddr;
      r.t = due(r_last[o.arid]);
      r_last[o.arid] = r.t;
      insert_read(r);
    end

    if (o.awvalid) begin
      aw_t a;
      `TB_CHECK("AXI AWLEN", 1, o.awlen)
      a.id = o.awid;
      a.addr = o.awaddr;
      a.beats = 0;
      aws.push_back(a);
    end

    // W beats follow AW order
    if (o.wvalid) begin
      line_t line;
      line_data_t d;
      if (aws.size() == 0) tb_ctx::fail("AXI W beat with no write address outstanding");
      line = pa_line(aws[0].addr);
      d = read_line(line);
      for (int b = 0; b < 32; b++)
        if (o.wstrb[b]) d[aws[0].beats*256+b*8+:8] = o.wdata[b*8+:8];
      mem[line] = d;
      `TB_CHECK("AXI WLAST", aws[0].beats == 1, o.wlast)
      aws[0].beats++;
      if (aws[0].beats == 2) begin
        wr_t b;
        b.id = aws[0].id;
        b.t = due(b_last[aws[0].id]);
        b.resp = beat_resp();
        b_last[aws[0].id] = b.t;
        insert_b(b);
        void'(aws.pop_front());
      end
    end

    // A beat shown last cycle was taken if ready was high with it
    if (b_shown && o.bready) begin
      void'(bs.pop_front());
      b_shown = 0;
    end
    if (!b_shown && bs.size() && bs[0].t <= tb_ctx::cycle) b_shown = 1;
    if (b_shown) begin
      i.bvalid = 1'b1;
      i.bid = bs[0].id;
      i.bresp = bs[0].resp;
    end

    if (r_shown && o.rready) begin
      r_shown = 0;
      if (r_beat == 1) begin
        void'(reads.pop_front());
        r_beat = 0;
      end else begin
        r_beat = 1;
      end
    end
    if (!r_shown && reads.size() && reads[0].t <= tb_ctx::cycle) begin
      line_data_t d = read_line(pa_line(reads[0].addr));
      r_shown = 1;
      r_cur.rvalid = 1'b1;
      r_cur.rid = reads[0].id;
      r_cur.rdata = d[r_beat*256+:256];
      r_cur.rresp = beat_resp();
      r_cur.rlast = r_beat == 1;
    end
    if (r_shown) begin
      i.rvalid = 1'b1;
      i.rid = r_cur.rid;
      i.rdata = r_cur.rdata;
      i.rresp = r_cur.rresp;
      i.rlast = r_cur.rlast;
    end
  endfunction
endclass

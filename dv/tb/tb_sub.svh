// Subordinate memory node on the fabric
class tb_sub;
  tb_mesh mesh;
  line_data_t mem[line_t];

  int read_lat_min = 150;
  int read_lat_max = 150;
  int dbid_lat_min = 2;
  int dbid_lat_max = 8;
  int write_lat_min = 20;
  int write_lat_max = 60;

  // Bandwidth cap in lines per cycle; zero means none
  real bw_cap = 0.0;
  real next_slot;

  // Error injection, percent per beat of home reads and per write
  int read_err_percent = 0;
  int write_err_percent = 0;

  // Directed errors on the next read (beat mask) or the next write Comp of a line
  logic [1:0] read_err_beats[line_t];
  bit write_err_lines[line_t];

  // Memory data from another node on the next home read of a line, sent ahead of ours
  node_t stray_src[line_t];
  longint strays;

  // A bogus beat on the next home read of a line, after the real beat given as first: a repeat
  // of that beat, or DataID 2 or 3. The other real beat follows bogus_gap cycles later, so a
  // home that counted the bogus beat would finish the read without it.
  typedef struct packed {
    logic     first;
    dataid_t  data_id;
    resperr_e resp_err;
  } bogus_beat_t;
  bogus_beat_t bogus_beat[line_t];
  int bogus_gap = 40;
  longint bogus_beats;

  // Requests seen per line, for the monitor tests
  int reads_of[line_t];
  int writes_of[line_t];
  longint reads;
  longint writes;

  localparam int OP_DATA = 0;
  localparam int OP_DBID = 1;
  localparam int OP_COMP = 2;
  localparam int OP_LATE_BEAT = 3;

  typedef struct packed {
    longint t;
    int kind;
    req_flit_t req;
    int dbid;
    logic beat;
    line_data_t data;
  } op_t;
  op_t ops[$];

  typedef struct packed {
    req_flit_t req;
    int beats;
    line_data_t data;
    logic [63:0] be;
  } wbuf_t;
  wbuf_t wbuf[int];
  int next_dbid;

  function new(tb_mesh mesh);
    this.mesh = mesh;
  endfunction

  function void reset();
    mem.delete();
    ops.delete();
    wbuf.delete();
    read_err_beats.delete();
    write_err_lines.delete();
    stray_src.delete();
    strays = 0;
    bogus_beat.delete();
    bogus_beats = 0;
    reads_of.delete();
    writes_of.delete();
    reads = 0;
    writes = 0;
    next_slot = 0;
    next_dbid = 0;
  endfunction

  function bit idle();
    return ops.size() == 0 && wbuf.size() == 0;
  endfunction

  function void fail_write_comp(line_t line);
    write_err_lines[line] = 1'b1;
  endfunction

  function line_data_t read_line(line_t line);
    bit [255:0] d0, d1;
    if (mem.exists(line)) return mem[line];
    cm_mem_pattern(longint'(line), d0, d1);
    return {d1, d0};
  endfunction

  function void schedule(op_t o);
    int i = ops.size();
    while (i > 0 && ops[i-1].t > o.t) i--;
    ops.insert(i, o);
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

  function void recv_req(req_flit_t f);
    op_t o;
    o = '0;
    o.req = f;
    `TB_ASSERT($sformatf("TXREQ address 0x%0h is in slice %0d", f.addr, SLICE_ID),
               f.addr[SLICE_LSB+:SLICE_W] == SLICE_ID)
    case (f.opcode)
      REQ_READ_NO_SNP: begin
        `TB_ASSERT($sformatf("ReadNoSnp return node 0x%02h is the home or a requester", f.return_nid),
                   f.return_nid == HOME_NID || is_rn(f.return_nid))
        reads_of[pa_line(f.addr)] = reads_of.exists(pa_line(f.addr)) ? reads_of[pa_line(f.addr)] + 1 : 1;
        reads++;
        if (f.return_nid == HOME_NID && stray_src.exists(pa_line(f.addr))) begin
          dat_flit_t d = '0;
          d.qos = f.qos;
          d.tgt_id = HOME_NID;
          d.src_id = stray_src[pa_line(f.addr)];
          d.txn_id = f.return_txn_id;
          d.home_nid = HOME_NID;
          d.opcode = DAT_COMP_DATA;
          d.resp = f.return_resp;
          d.dbid = f.txn_id;
          d.be = '1;
          d.data_id = dataid_t'(strays % 2);
          d.data = tb_rng::data256();
          mesh.send_dat(d);
          if (tb_ctx::trace)
            $display("%0d stray CompData from node 0x%02h on ID 0x%03h beat %0d: %h", tb_ctx::cycle, d.src_id,
                     d.txn_id, d.data_id, d.data);
          stray_src.delete(pa_line(f.addr));
          strays++;
        end
        o.kind = OP_DATA;
        o.t = slot() + tb_rng::range(read_lat_min, read_lat_max);
        schedule(o);
      end
      REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL: begin
        wbuf_t w;
        writes_of[pa_line(f.addr)] = writes_of.exists(pa_line(f.addr)) ? writes_of[pa_line(f.addr)] + 1 : 1;
        writes++;
        do next_dbid = (next_dbid + 1) % 4095; while (wbuf.exists(next_dbid));
        w = '0;
        w.req = f;
        wbuf[next_dbid] = w;
        o.kind = OP_DBID;
        o.dbid = next_dbid;
        o.t = tb_ctx::cycle + tb_rng::range(dbid_lat_min, dbid_lat_max);
        schedule(o);
      end
      default: tb_ctx::fail($sformatf("subordinate got TXREQ opcode 0x%02h", f.opcode));
    endcase
  endfunction

  function void recv_dat(dat_flit_t f);
    int dbid = int'(f.txn_id);
    if (f.opcode != DAT_NON_COPY_BACK_WR_DATA)
      tb_ctx::fail($sformatf("subordinate got DAT opcode 0x%0h", f.opcode));
    if (!wbuf.exists(dbid) || wbuf[dbid].beats[f.data_id])
      tb_ctx::fail($sformatf("subordinate got write data beat %0d on DBID 0x%03h it did not expect", f.data_id, dbid));
    wbuf[dbid].beats[f.data_id] = 1'b1;
    wbuf[dbid].data[f.data_id*256+:256] = f.data;
    wbuf[dbid].be[f.data_id*32+:32] = f.be;
    if (wbuf[dbid].beats == 2'b11) begin
      wbuf_t w = wbuf[dbid];
      line_t line = pa_line(w.req.addr);
      line_data_t d = read_line(line);
      op_t o;
      if (w.req.opcode == REQ_WRITE_NO_SNP_FULL)
        `TB_CHECK("WriteNoSnpFull byte enables", 64'hffffffffffffffff, w.be)
      for (int b = 0; b < 64; b++) if (w.be[b]) d[b*8+:8] = w.data[b*8+:8];
      mem[line] = d;
      o = '0;
      o.kind = OP_COMP;
      o.req = w.req;
      o.t = slot() + tb_rng::range(write_lat_min, write_lat_max);
      schedule(o);
      wbuf.delete(dbid);
    end
  endfunction

  function dat_flit_t read_beat(req_flit_t req, int b, line_data_t line_data);
    dat_flit_t d = '0;
    d.qos = req.qos;
    d.tgt_id = req.return_nid;
    d.src_id = SN_NID;
    d.txn_id = req.return_txn_id;
    d.home_nid = req.src_id;
    d.opcode = DAT_COMP_DATA;
    d.resp = req.return_resp;
    d.dbid = req.txn_id;
    d.be = '1;
    d.data_id = dataid_t'(b);
    d.data = line_data[b*256+:256];
    d.resp_err = (req.return_nid == HOME_NID && read_err_percent > 0 &&
                  tb_rng::chance(read_err_percent)) ? RESPERR_DERR : RESPERR_OK;
    return d;
  endfunction

  function void step();
    while (ops.size() && ops[0].t <= tb_ctx::cycle) begin
      op_t o = ops.pop_front();
      case (o.kind)
        OP_DATA: begin
          dat_flit_t d;
          line_t line = pa_line(o.req.addr);
          line_data_t line_data = read_line(line);
          logic [1:0] bad = '0;
          if (read_err_beats.exists(line)) begin
            bad = read_err_beats[line];
            read_err_beats.delete(line);
          end
          if (o.req.return_nid == HOME_NID && bogus_beat.exists(line)) begin
            bogus_beat_t x = bogus_beat[line];
            op_t late = o;
            bogus_beat.delete(line);
            `TB_ASSERT("no read error armed beside a bogus beat", bad == '0)
            d = read_beat(o.req, int'(x.first), line_data);
            mesh.send_dat(d);
            d.data_id = x.data_id;
            d.data = tb_rng::data256();
            d.resp_err = x.resp_err;
            mesh.send_dat(d);
            if (tb_ctx::trace)
              $display("%0d bogus CompData on ID 0x%03h beat %0d: %h", tb_ctx::cycle, d.txn_id, d.data_id, d.data);
            bogus_beats++;
            late.kind = OP_LATE_BEAT;
            late.beat = !x.first;
            late.data = line_data;
            late.t = tb_ctx::cycle + bogus_gap;
            schedule(late);
          end else begin
            for (int b = 0; b < 2; b++) begin
              d = read_beat(o.req, b, line_data);
              if (bad[b]) begin
                d.resp_err = RESPERR_DERR;
                if (o.req.return_nid != HOME_NID) tb_ctx::model(cm_sub_dmt_error(int'(o.req.txn_id), b));
              end
              if (o.req.return_nid == HOME_NID) mesh.send_dat(d);
              else mesh.send_node_dat(d);
            end
          end
        end
        OP_LATE_BEAT: mesh.send_dat(read_beat(o.req, int'(o.beat), o.data));
        OP_DBID, OP_COMP: begin
          rsp_flit_t r = '0;
          r.qos = o.req.qos;
          r.tgt_id = o.req.src_id;
          r.src_id = SN_NID;
          r.txn_id = o.req.txn_id;
          r.opcode = o.kind == OP_DBID ? RSP_DBID_RESP : RSP_COMP;
          r.dbid = txn_t'(o.dbid);
          if (o.kind == OP_COMP && write_err_percent > 0 && tb_rng::chance(write_err_percent))
            r.resp_err = RESPERR_NDERR;
          if (o.kind == OP_COMP && write_err_lines.exists(pa_line(o.req.addr))) begin
            r.resp_err = RESPERR_NDERR;
            write_err_lines.delete(pa_line(o.req.addr));
          end
          mesh.send_rsp(r);
        end
        default: ;
      endcase
    end
  endfunction
endclass

// Fabric between the home, the requesters and the subordinate
class tb_mesh;
  int latency = 4;

  // Credits the mesh hands the home for its TX channels
  int tx_pool_size[4] = '{16, 16, 16, 16};
  int tx_pool[4];
  int home_credits[4];
  bit withhold[4];
  int withhold_percent[4];

  // Credits the home hands the mesh for its RX channels
  int rx_credits[3];
  int rx_credit_limit[3] = '{RXREQ_CREDITS, RXRSP_CREDITS, RXDAT_CREDITS};
  longint first_rx_credit[3];
  int rx_stall_percent = 0;

  // Extra delay on forwarded snoop responses toward the home
  int fwd_resp_delay = 0;

  typedef struct {
    longint t;
    req_flit_t f;
  } req_ev_t;
  typedef struct {
    longint t;
    rsp_flit_t f;
  } rsp_ev_t;
  typedef struct {
    longint t;
    snp_flit_t f;
  } snp_ev_t;
  typedef struct {
    longint t;
    dat_flit_t f;
  } dat_ev_t;

  req_ev_t to_home_req[$];
  rsp_ev_t to_home_rsp[$];
  dat_ev_t to_home_dat[$];
  req_ev_t from_home_req[$];
  rsp_ev_t from_home_rsp[$];
  snp_ev_t from_home_snp[$];
  dat_ev_t from_home_dat[$];
  dat_ev_t node_dat[$];

  rsp_flit_t stray_rsp[$];
  dat_flit_t stray_dat[$];

  tb_rn rn[NUM_RN];
  tb_sub sub;

  longint flits;

  function void reset();
    for (int c = 0; c < 4; c++) begin
      tx_pool[c] = tx_pool_size[c];
      home_credits[c] = 0;
    end
    for (int c = 0; c < 3; c++) begin
      rx_credits[c] = 0;
      first_rx_credit[c] = -1;
    end
    to_home_req.delete();
    to_home_rsp.delete();
    to_home_dat.delete();
    from_home_req.delete();
    from_home_rsp.delete();
    from_home_snp.delete();
    from_home_dat.delete();
    node_dat.delete();
    stray_rsp.delete();
    stray_dat.delete();
  endfunction

  function bit empty();
    return to_home_req.size() == 0 && to_home_rsp.size() == 0 && to_home_dat.size() == 0 &&
           from_home_req.size() == 0 && from_home_rsp.size() == 0 && from_home_snp.size() == 0 &&
           from_home_dat.size() == 0 && node_dat.size() == 0;
  endfunction

  // Node to home
  function void send_req(req_flit_t f);
    req_ev_t e;
    e.t = tb_ctx::cycle + latency;
    e.f = f;
    to_home_req.push_back(e);
  endfunction

  function void send_rsp(rsp_flit_t f);
    rsp_ev_t e;
    int i;
    e.t = tb_ctx::cycle + latency;
    if (f.opcode == RSP_SNP_RESP_FWDED) e.t += fwd_resp_delay;
    e.f = f;
    i = to_home_rsp.size();
    while (i > 0 && to_home_rsp[i-1].t > e.t) i--;
    to_home_rsp.insert(i, e);
  endfunction

  function void send_dat(dat_flit_t f);
    dat_ev_t e;
    int i;
    e.t = tb_ctx::cycle + latency;
    if (f.opcode == DAT_SNP_RESP_DATA_FWDED) e.t += fwd_resp_delay;
    e.f = f;
    i = to_home_dat.size();
    while (i > 0 && to_home_dat[i-1].t > e.t) i--;
    to_home_dat.insert(i, e);
  endfunction

  // Node to node (DMT and DCT data)
  function void send_node_dat(dat_flit_t f);
    dat_ev_t e;
    e.t = tb_ctx::cycle + latency;
    e.f = f;
    node_dat.push_back(e);
  endfunction

  // Home to node, called when the home sends on a TX channel
  function void home_req(req_flit_t f);
    req_ev_t e;
    e.t = tb_ctx::cycle + latency;
    e.f = f;
    from_home_req.push_back(e);
  endfunction

  function void home_rsp(rsp_flit_t f);
    rsp_ev_t e;
    e.t = tb_ctx::cycle + latency;
    e.f = f;
    from_home_rsp.push_back(e);
  endfunction

  function void home_snp(snp_flit_t f);
    snp_ev_t e;
    e.t = tb_ctx::cycle + latency;
    e.f = f;
    from_home_snp.push_back(e);
  endfunction

  function void home_dat(dat_flit_t f);
    dat_ev_t e;
    e.t = tb_ctx::cycle + latency;
    e.f = f;
    from_home_dat.push_back(e);
  endfunction

  function void route_dat(dat_flit_t f);
    if (is_rn(f.tgt_id)) rn[f.tgt_id-RN_BASE].recv_dat(f);
    else if (f.tgt_id == SN_NID) sub.recv_dat(f);
    else stray_dat.push_back(f);
  endfunction

  // Deliver everything due this cycle; a delivered home flit frees its credit
  function void deliver();
    longint now = tb_ctx::cycle;
    while (from_home_req.size() && from_home_req[0].t <= now) begin
      req_flit_t f = from_home_req.pop_front().f;
      tx_pool[CH_REQ]++;
      if (f.tgt_id == SN_NID) sub.recv_req(f);
      else tb_ctx::fail($sformatf("TXREQ flit routed to node 0x%02h, not the subordinate", f.tgt_id));
    end
    while (from_home_rsp.size() && from_home_rsp[0].t <= now) begin
      rsp_flit_t f = from_home_rsp.pop_front().f;
      tx_pool[CH_RSP]++;
      if (is_rn(f.tgt_id)) rn[f.tgt_id-RN_BASE].recv_rsp(f);
      else stray_rsp.push_back(f);
    end
    while (from_home_snp.size() && from_home_snp[0].t <= now) begin
      snp_flit_t f = from_home_snp.pop_front().f;
      tx_pool[CH_SNP]++;
      if (is_rn(f.tgt_id)) rn[f.tgt_id-RN_BASE].recv_snp(f);
      else tb_ctx::fail($sformatf("snoop routed to node 0x%02h, not a requester", f.tgt_id));
    end
    while (from_home_dat.size() && from_home_dat[0].t <= now) begin
      dat_flit_t f = from_home_dat.pop_front().f;
      tx_pool[CH_DAT]++;
      route_dat(f);
    end
    while (node_dat.size() && node_dat[0].t <= now) begin
      dat_flit_t f = node_dat.pop_front().f;
      route_dat(f);
    end
  endfunction

  // Count credits the home returned on its lcrdv outputs
  function void take_rx_credit(int ch, bit pulse);
    if (!pulse) return;
    rx_credits[ch]++;
    if (first_rx_credit[ch] < 0) first_rx_credit[ch] = tb_ctx::cycle;
    if (rx_credits[ch] > rx_credit_limit[ch])
      tb_ctx::fail($sformatf("RX channel %0d link credit overflow: the home returned %0d credits, it advertises %0d",
                             ch, rx_credits[ch], rx_credit_limit[ch]));
  endfunction

  // TX credit pulses to the home, one per channel per cycle at most
  function void tx_credit_pulses(output bit pulse[4]);
    for (int c = 0; c < 4; c++) begin
      bit hold = withhold[c] || (withhold_percent[c] > 0 && tb_rng::chance(withhold_percent[c]));
      pulse[c] = 0;
      if (tx_pool[c] > 0 && !hold) begin
        pulse[c] = 1;
        tx_pool[c]--;
        home_credits[c]++;
      end
    end
  endfunction

  // A flit left the home on TX channel ch
  function void home_used_credit(int ch, string name);
    if (home_credits[ch] == 0)
      tb_ctx::fail($sformatf("%s valid without a link credit", name));
    home_credits[ch]--;
    tb_ctx::checks++;
    flits++;
  endfunction

  function bit rx_stall();
    return rx_stall_percent > 0 && tb_rng::chance(rx_stall_percent);
  endfunction
endclass

// The models, stepped once per clock from tb_top
class tb_env;
  tb_mesh mesh;
  tb_rn rn[NUM_RN];
  tb_sub sub;
  tb_axi_mem axi;
  tb_sb sb;
  bit axi_build;

  longint unsigned fresh_next = 0;
  longint watchdog_cycles = 20000;
  longint last_progress;
  longint reset_release = -1;
  bit in_reset_last = 1;

  // APB accesses, carried out by tb_top
  apb_op_t apb_ops[$];
  apb_res_t apb_results[$];
  bit apb_start_in_reset;

  // The mesh, the requesters, the memory and the APB requester enter reset at the first edge at
  // which i_rst_n is sampled low, as a system resets them with the block, and still leave it
  // with the block's logic. Otherwise they follow the logic's own reset, two cycles late.
  bit reset_on_input;

  function bit models_in_reset(bit logic_in_reset, bit input_low);
    return logic_in_reset || (reset_on_input && input_low);
  endfunction

  // Reset behaviour seen at the ports
  longint first_rxreq_valid = -1;

  function new(bit axi_build);
    this.axi_build = axi_build;
    mesh = new();
    sub = new(mesh);
    axi = new();
    sb = new();
    mesh.sub = sub;
    for (int r = 0; r < NUM_RN; r++) begin
      rn[r] = new(r, mesh, this);
      mesh.rn[r] = rn[r];
    end
    reset_models();
  endfunction

  function void reset_models();
    mesh.reset();
    sub.reset();
    axi.reset();
    for (int r = 0; r < NUM_RN; r++) rn[r].reset();
    cm_reset();
    fresh_next = 0;
    first_rxreq_valid = -1;
    last_progress = tb_ctx::cycle;
  endfunction

  function longint unsigned fresh_k();
    return fresh_next++;
  endfunction

  function bit idle();
    if (!mesh.empty() || !sub.idle()) return 0;
    if (axi_build && !axi.idle()) return 0;
    for (int r = 0; r < NUM_RN; r++) if (!rn[r].idle()) return 0;
    return 1;
  endfunction

  function int outstanding();
    int n = 0;
    for (int r = 0; r < NUM_RN; r++) n += rn[r].ot.size();
    return n;
  endfunction

  function void traffic(bit enable);
    for (int r = 0; r < NUM_RN; r++) rn[r].tr.enable = enable;
  endfunction

  function void clear_stats();
    for (int r = 0; r < NUM_RN; r++) rn[r].clear_stats();
  endfunction

  function void check_quiet_in_reset(dut_out_t o);
    `TB_ASSERT("no TX valid while reset is asserted",
               !o.txreq_valid && !o.txrsp_valid && !o.txsnp_valid && !o.txdat_valid)
    `TB_ASSERT("no link credit returned while reset is asserted",
               !o.rxreq_lcrdv && !o.rxrsp_lcrdv && !o.rxdat_lcrdv)
    `TB_ASSERT("APB PREADY low while reset is asserted", !o.apb_pready)
  endfunction

  function void step(dut_out_t o, bit in_reset, bit reset_now, output dut_in_t i);
    bit pulse[4];
    i = '0;
    if (in_reset) begin
      if (reset_now && tb_ctx::cycle > 1 + RESET_LATENCY) check_quiet_in_reset(o);
      if (!in_reset_last) reset_models();
      in_reset_last = 1;
      return;
    end
    if (in_reset_last) begin
      reset_release = tb_ctx::cycle;
      last_progress = tb_ctx::cycle;
      in_reset_last = 0;
    end
    tb_retry_check::sample_pool();

    // Home outputs
    if (o.txreq_valid) begin
      if (axi_build) tb_ctx::fail("TXREQ valid in the AXI build");
      mesh.home_used_credit(CH_REQ, "TXREQ");
      sb.tx_req(o.txreq);
      mesh.home_req(o.txreq);
      last_progress = tb_ctx::cycle;
    end
    if (o.txrsp_valid) begin
      mesh.home_used_credit(CH_RSP, "TXRSP");
      sb.tx_rsp(o.txrsp);
      mesh.home_rsp(o.txrsp);
      last_progress = tb_ctx::cycle;
    end
    if (o.txsnp_valid) begin
      mesh.home_used_credit(CH_SNP, "TXSNP");
      sb.tx_snp(o.txsnp);
      mesh.home_snp(o.txsnp);
      last_progress = tb_ctx::cycle;
    end
    if (o.txdat_valid) begin
      mesh.home_used_credit(CH_DAT, "TXDAT");
      sb.tx_dat(o.txdat);
      mesh.home_dat(o.txdat);
      last_progress = tb_ctx::cycle;
    end
    mesh.take_rx_credit(0, o.rxreq_lcrdv);
    mesh.take_rx_credit(1, o.rxrsp_lcrdv);
    mesh.take_rx_credit(2, o.rxdat_lcrdv);

    // Nodes
    mesh.deliver();
    for (int r = 0; r < NUM_RN; r++) rn[r].step();
    sub.step();

    // Home inputs, each only with a credit the home returned
    if (mesh.to_home_req.size() && mesh.to_home_req[0].t <= tb_ctx::cycle && mesh.rx_credits[0] > 0 &&
        !mesh.rx_stall()) begin
      i.rxreq_valid = 1'b1;
      i.rxreq = mesh.to_home_req.pop_front().f;
      mesh.rx_credits[0]--;
      if (first_rxreq_valid < 0) first_rxreq_valid = tb_ctx::cycle;
      sb.rx_req(i.rxreq);
      tb_cov::rx_req(this, i.rxreq);
      last_progress = tb_ctx::cycle;
    end
    if (mesh.to_home_rsp.size() && mesh.to_home_rsp[0].t <= tb_ctx::cycle && mesh.rx_credits[1] > 0 &&
        !mesh.rx_stall()) begin
      i.rxrsp_valid = 1'b1;
      i.rxrsp = mesh.to_home_rsp.pop_front().f;
      mesh.rx_credits[1]--;
      sb.rx_rsp(i.rxrsp);
      last_progress = tb_ctx::cycle;
    end
    if (mesh.to_home_dat.size() && mesh.to_home_dat[0].t <= tb_ctx::cycle && mesh.rx_credits[2] > 0 &&
        !mesh.rx_stall()) begin
      i.rxdat_valid = 1'b1;
      i.rxdat = mesh.to_home_dat.pop_front().f;
      mesh.rx_credits[2]--;
      sb.rx_dat(i.rxdat);
      last_progress = tb_ctx::cycle;
    end

    mesh.tx_credit_pulses(pulse);
    i.txreq_lcrdv = pulse[CH_REQ];
    i.txrsp_lcrdv = pulse[CH_RSP];
    i.txsnp_lcrdv = pulse[CH_SNP];
    i.txdat_lcrdv = pulse[CH_DAT];

    // Watchdog
    if (axi_build && axi.last_move > last_progress) last_progress = axi.last_move;
    if (!idle() && tb_ctx::cycle - last_progress > watchdog_cycles)
      tb_ctx::fail($sformatf("watchdog: no flit moved for %0d cycles with %0d requests outstanding (%0d waiting in the mesh toward the home)",
                             watchdog_cycles, outstanding(),
                             mesh.to_home_req.size() + mesh.to_home_rsp.size() + mesh.to_home_dat.size()));
  endfunction
endclass

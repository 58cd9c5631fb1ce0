// Resets that the other side of a port sees first

  typedef enum int {
    CUT_APB_SETUP,
    CUT_APB_ACCESS,
    CUT_LINK,
    CUT_R_BEAT,
    CUT_B_RESPONSE
  } reset_cut_e;

  // Cycles of traffic we wait for a handshake state to time a reset against
  localparam int CUT_SEARCH = 40000;
  localparam int CUT_PATTERN_CYCLES = 1500;

  // The home has not been seen to hold BREADY low with BVALID high, so after this many cycles of
  // search the B cut takes a response that the home accepts at the first edge of reset
  localparam int CUT_B_LOW_SEARCH = 10000;

  // TX channels whose credits are withheld, by channel number: none, TXRSP, TXDAT, both, all four
  localparam logic [3:0] CUT_HOLDS[5] = '{
      4'b0000,
      4'(1 << CH_RSP),
      4'(1 << CH_DAT),
      4'((1 << CH_RSP) | (1 << CH_DAT)),
      4'b1111
  };

  // The models reset with i_rst_n, so at the first edge at which it is sampled low the other
  // side is in reset and drops whatever it was driving. Each reset falls at a negedge at which
  // the state named by the cut is driven, so that edge samples it.
  task other_side_reset_round(reset_cut_e cut);
    longint start;
    longint rsp_sent, dat_sent;
    logic [31:0] value;
    apb_res_t res;
    bit apb_cut = cut == CUT_APB_SETUP || cut == CUT_APB_ACCESS;
    int pattern = 0;
    string name = cut.name();

    traffic_random(256, -1);
    cycles(300 + tb_rng::below(600));

    // Wait for the state to cut
    start = tb_ctx::cycle;
    if (apb_cut) begin
      apb_op_t op;
      while (env.apb_ops.size() != 0 || env.apb_results.size() != 0 || vif.apb_setup || vif.apb_access) begin
        @(negedge vif.clk);
        if (tb_ctx::cycle - start > 100) tb_ctx::fail("APB did not go idle before the reset");
      end
      op.write = 1'b1;
      op.addr = REG_CLASS_WEIGHT;
      op.wdata = 32'h0f0f;
      env.apb_ops.push_back(op);
      @(negedge vif.clk);
      if (cut == CUT_APB_ACCESS) @(negedge vif.clk);
      `TB_ASSERT($sformatf("%s: APB phase in place when i_rst_n falls", name),
                 cut == CUT_APB_SETUP ? vif.apb_setup : vif.apb_access)
    end else begin
      while (1) begin
        bit found;
        case (cut)
          CUT_LINK: found = vif.rx_valid && vif.tx_lcrdv;
          CUT_R_BEAT: found = vif.axi_rvalid && !vif.axi_rready;
          default: found = vif.axi_bvalid && (!vif.axi_bready || tb_ctx::cycle - start > CUT_B_LOW_SEARCH);
        endcase
        if (found) break;
        @(negedge vif.clk);
        if (tb_ctx::cycle - start > CUT_SEARCH)
          tb_ctx::fail($sformatf("%s: the state to cut was not seen in %0d cycles of traffic", name, CUT_SEARCH));

        // A ready held low may need the home's TX side backed up, so we withhold TX credits in
        // turn
        if ((tb_ctx::cycle - start) % CUT_PATTERN_CYCLES == 0) begin
          pattern = (pattern + 1) % $size(CUT_HOLDS);
          for (int c = 0; c < 4; c++) env.mesh.withhold[c] = CUT_HOLDS[pattern][c];
        end
      end
      env.mesh.withhold = '{0, 0, 0, 0};
    end
    if (cut == CUT_B_RESPONSE && vif.axi_bready) name = {name, " and BREADY high (BREADY was not seen low)"};
    else if (cut == CUT_B_RESPONSE) name = {name, " and BREADY low"};
    $display("other_side_reset %s: i_rst_n sampled low at the edge of cycle %0d with %s, TX credits withheld on channels 0x%0h",
             tb_ctx::variant, tb_ctx::cycle + 1, name, CUT_HOLDS[pattern]);

    // Reset, an APB read in cycle 0 and a flit at the first RXRSP and RXDAT credits
    system_reset(4 + tb_rng::below(16), 1, 1);
    if (apb_cut) begin
      res = env.apb_results.pop_front();
      $display("other_side_reset %s: the APB write cut by the reset was %s", tb_ctx::variant,
               res.dropped ? "dropped by the requester" : "answered in the first cycle of reset");
      if (cut == CUT_APB_SETUP) `TB_CHECK("APB write in its setup phase dropped by the requester", 1, res.dropped)
    end
    fork
      check_first_apb();
      reset_sink_flits(rsp_sent, dat_sent);
    join
    `TB_CHECK("RXRSP flit sent in the cycle of the first RXRSP credit", env.mesh.first_rx_credit[1], rsp_sent)
    `TB_CHECK("RXDAT flit sent in the cycle of the first RXDAT credit", env.mesh.first_rx_credit[2], dat_sent)
    wait_filter_init(1);
    `TB_CHECK("RXRSP credits back after the sink flit", RXRSP_CREDITS, env.mesh.rx_credits[1])
    `TB_CHECK("RXDAT credits back after the sink flit", RXDAT_CREDITS, env.mesh.rx_credits[2])
    apb_read(REG_SF_STATUS, value);
    `TB_CHECK("SF_STATUS INIT_DONE", 1, value[0])
    apb_read(REG_CLASS_WEIGHT, value);
    `TB_CHECK("CLASS_WEIGHT at its reset value", 32'h1111, value)
    check_errors();
  endtask

  // +cuts=<mask> runs a subset of the cuts, one bit each in the order of reset_cut_e
  task t_other_side_reset();
    int cuts = '1;
    void'($value$plusargs("cuts=%d", cuts));
    env.reset_on_input = 1;
    for (int cut = CUT_APB_SETUP; cut <= CUT_B_RESPONSE; cut++)
      if (cuts[cut] && (env.axi_build || (cut != CUT_R_BEAT && cut != CUT_B_RESPONSE)))
        other_side_reset_round(reset_cut_e'(cut));

    // Traffic after the last reset, checked against the model to the end
    cycles(2000);
    env.traffic(0);
    wait_idle();
    `TB_ASSERT("requests completed after the last reset", total_done() > 100)
  endtask

// Angler-HN top-level testbench

module tb_top
  import ahn_pkg::*;
  import tb_pkg::*;
#(
  parameter int MEM_PORT_SEL = 0
);

  logic clk = 1'b0;
  logic rst_n;
  logic rst_prev = 1'b0;

  // The slice registers its reset twice, so its logic enters and leaves reset
  // that much later than the input. The models and checks follow the delayed
  // copy, except that a test can have the models enter reset with the input.
  logic [RESET_LATENCY-1:0] rst_delay = '0;
  logic block_rst_n;

  always #1 clk = ~clk;

  dut_out_t dout;
  dut_in_t din = '0;
  axi_out_t aout;
  axi_in_t ain = '0;

  // APB
  logic apb_psel = 1'b0;
  logic apb_penable = 1'b0;
  logic apb_pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] apb_paddr = '0;
  logic [31:0] apb_pwdata = '0;
  logic [31:0] apb_prdata;
  logic apb_pslverr;
  logic irq;

  ahn_top #(
    .MEM_PORT(mem_port_e'(MEM_PORT_SEL))
  ) dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_home_nid(HOME_NID),
    .i_slice_id(SLICE_ID),
    .i_sn_nid(SN_NID),
    .i_rn_base(RN_BASE),
    .i_rxreq_valid(din.rxreq_valid),
    .i_rxreq_flit(din.rxreq),
    .o_rxreq_lcrdv(dout.rxreq_lcrdv),
    .i_rxrsp_valid(din.rxrsp_valid),
    .i_rxrsp_flit(din.rxrsp),
    .o_rxrsp_lcrdv(dout.rxrsp_lcrdv),
    .i_rxdat_valid(din.rxdat_valid),
    .i_rxdat_flit(din.rxdat),
    .o_rxdat_lcrdv(dout.rxdat_lcrdv),
    .o_txreq_valid(dout.txreq_valid),
    .o_txreq_flit(dout.txreq),
    .i_txreq_lcrdv(din.txreq_lcrdv),
    .o_txrsp_valid(dout.txrsp_valid),
    .o_txrsp_flit(dout.txrsp),
    .i_txrsp_lcrdv(din.txrsp_lcrdv),
    .o_txsnp_valid(dout.txsnp_valid),
    .o_txsnp_flit(dout.txsnp),
    .i_txsnp_lcrdv(din.txsnp_lcrdv),
    .o_txdat_valid(dout.txdat_valid),
    .o_txdat_flit(dout.txdat),
    .i_txdat_lcrdv(din.txdat_lcrdv),
    .o_axi_awvalid(aout.awvalid),
    .i_axi_awready(ain.awready),
    .o_axi_awid(aout.awid),
    .o_axi_awaddr(aout.awaddr),
    .o_axi_awlen(aout.awlen),
    .o_axi_awsize(aout.awsize),
    .o_axi_awburst(aout.awburst),
    .o_axi_awcache(aout.awcache),
    .o_axi_awprot(aout.awprot),
    .o_axi_awqos(aout.awqos),
    .o_axi_wvalid(aout.wvalid),
    .i_axi_wready(ain.wready),
    .o_axi_wdata(aout.wdata),
    .o_axi_wstrb(aout.wstrb),
    .o_axi_wlast(aout.wlast),
    .i_axi_bvalid(ain.bvalid),
    .o_axi_bready(aout.bready),
    .i_axi_bid(ain.bid),
    .i_axi_bresp(ain.bresp),
    .o_axi_arvalid(aout.arvalid),
    .i_axi_arready(ain.arready),
    .o_axi_arid(aout.arid),
    .o_axi_araddr(aout.araddr),
    .o_axi_arlen(aout.arlen),
    .o_axi_arsize(aout.arsize),
    .o_axi_arburst(aout.arburst),
    .o_axi_arcache(aout.arcache),
    .o_axi_arprot(aout.arprot),
    .o_axi_arqos(aout.arqos),
    .i_axi_rvalid(ain.rvalid),
    .o_axi_rready(aout.rready),
    .i_axi_rid(ain.rid),
    .i_axi_rdata(ain.rdata),
    .i_axi_rresp(ain.rresp),
    .i_axi_rlast(ain.rlast),
    .i_apb_psel(apb_psel),
    .i_apb_penable(apb_penable),
    .i_apb_pwrite(apb_pwrite),
    .i_apb_paddr(apb_paddr),
    .i_apb_pwdata(apb_pwdata),
    .i_apb_pstrb(4'hf),
    .i_apb_pprot(3'b000),
    .o_apb_pready(dout.apb_pready),
    .o_apb_prdata(apb_prdata),
    .o_apb_pslverr(apb_pslverr),
    .o_irq(irq)
  );

  tb_env env;

  // APB agent: one access at a time, setup then access phase
  int apb_state = 0;
  int apb_wait = 0;

  // Result of the access at the head of the queue, answered or dropped by a reset
  function automatic void apb_done(logic [31:0] rdata, logic slverr, logic dropped);
    apb_res_t r;
    r.rdata = rdata;
    r.slverr = slverr;
    r.wait_cycles = apb_wait;
    r.dropped = dropped;
    env.apb_results.push_back(r);
    void'(env.apb_ops.pop_front());
  endfunction

  // Models run on the rising edge and see the outputs from before it
  always @(posedge clk) begin
    dut_in_t next_in;
    axi_in_t next_axi;
    bit models_in_reset;
    bit apb_in_reset;
    tb_ctx::cycle++;
    models_in_reset = env != null ? env.models_in_reset(!rst_prev, !rst_n) : !rst_prev;
    apb_in_reset = env != null ? env.models_in_reset(1'b0, !rst_n) : 1'b0;
    if (block_rst_n && dut.u_tracker.o_retire_valid)
      tb_ctx::retire_cycle[int'(dut.u_tracker.o_retire.id)] = tb_ctx::cycle - 1;
    if (block_rst_n && dut.u_tracker.u_retire.ack_retire && dut.u_tracker.u_retire.held_valid_r)
      tb_ctx::ack_beside_held++;
    if (env != null) begin
      env.step(dout, models_in_reset, !rst_prev && !block_rst_n, next_in);
      din <= next_in;
      env.axi.check_idle_outputs(aout, MEM_PORT_SEL == 0,
                                 !rst_prev && !block_rst_n && tb_ctx::cycle > 1 + RESET_LATENCY);
      if (MEM_PORT_SEL != 0) begin
        if (models_in_reset) begin
          env.axi.reset();
          ain <= '0;
        end else begin
          env.axi.step(aout, next_axi);
          ain <= next_axi;
        end
      end
    end
    rst_delay <= {rst_delay[RESET_LATENCY-2:0], rst_n};
    rst_prev <= block_rst_n;

    // A transfer that the reset cuts off before PREADY is dropped
    if (env != null && apb_in_reset && apb_state != 0 && !(apb_state == 2 && dout.apb_pready)) begin
      apb_done('0, 1'b0, 1'b1);
      apb_psel <= 1'b0;
      apb_penable <= 1'b0;
      apb_state <= 0;
    end else if (env != null) case (apb_state)
      0: if (env.apb_ops.size() != 0 && !apb_in_reset && (block_rst_n || env.apb_start_in_reset)) begin
        apb_psel <= 1'b1;
        apb_penable <= 1'b0;
        apb_pwrite <= env.apb_ops[0].write;
        apb_paddr <= env.apb_ops[0].addr;
        apb_pwdata <= env.apb_ops[0].wdata;
        apb_state <= 1;
        apb_wait <= 0;
      end
      1: begin
        apb_penable <= 1'b1;
        apb_state <= 2;
      end
      default: begin
        if (dout.apb_pready) begin
          apb_done(apb_prdata, apb_pslverr, 1'b0);
          apb_psel <= 1'b0;
          apb_penable <= 1'b0;
          apb_state <= 0;
        end else begin
          apb_wait <= apb_wait + 1;
          if (apb_wait > 1000) tb_ctx::fail($sformatf("APB access to 0x%03h never completed", apb_paddr));
        end
      end
    endcase
  end

  tb_cover u_cover (
    .clk(clk),
    .rst_n(block_rst_n),
    .din(din),
    .dout(dout),
    .ain(ain),
    .aout(aout),
    .apb_psel(apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite(apb_pwrite),
    .apb_paddr(apb_paddr),
    .apb_prdata(apb_prdata)
  );

  tb_if tif ();
  tb_tests tests;

  assign tif.clk = clk;
  assign tif.irq = irq;
  assign rst_n = tif.rst_n;
  assign block_rst_n = rst_delay[RESET_LATENCY-1];
  assign tif.axi_rvalid = ain.rvalid;
  assign tif.axi_rready = aout.rready;
  assign tif.axi_bvalid = ain.bvalid;
  assign tif.axi_bready = aout.bready;
  assign tif.apb_setup = apb_psel && !apb_penable;
  assign tif.apb_access = apb_psel && apb_penable;
  assign tif.rx_valid = din.rxreq_valid || din.rxrsp_valid || din.rxdat_valid;
  assign tif.tx_lcrdv = din.txreq_lcrdv || din.txrsp_lcrdv || din.txsnp_lcrdv || din.txdat_lcrdv;

  // ------------------------------------------------------------------
  // Filter RAM checkpoint

  localparam int SF_SETTLE_TRIES = 16;
  localparam int SF_SETTLE_GAP = 8;

  // Word layout, taken from the specification rather than the package
  typedef struct packed {
    logic        spare;
    logic [7:0]  ecc;
    logic [29:0] tag;
    logic [1:0]  state;
    logic [4:0]  owner;
    logic [31:0] presence;
  } sf_view_t;

  int sf_scan_sets[$];
  logic [SF_COLUMN_W-1:0] sf_scan_word[SF_SETS][SF_WAYS][SF_COLUMNS];
  bit sf_scan_missing[SF_SETS][SF_WAYS][SF_COLUMNS];
  bit sf_scan_go = 1'b0;
  int sf_phase = 0;
  int sf_tries;
  int sf_wait;

  // Each macro copies the rows of the wanted sets. Column c holds word bits 39c+38 to 39c.
  for (genvar bank = 0; bank < SF_BANKS; bank++) begin : g_sf_bank
    for (genvar way = 0; way < SF_WAYS; way++) begin : g_sf_way
      for (genvar column = 0; column < SF_COLUMNS; column++) begin : g_sf_column
        always @(posedge clk) begin
          if (sf_scan_go) begin
            foreach (sf_scan_sets[i]) begin
              int set;
              sf_row_t row;
              set = sf_scan_sets[i];
              row = sf_row_t'(set >> 1);
              if (set % SF_BANKS == bank) begin
                if (dut.u_filter_side.u_sf.u_array.g_bank[bank].g_way[way].g_column[column].u_ram.g_array.storage.exists(row)) begin
                  sf_scan_word[set][way][column] =
                      dut.u_filter_side.u_sf.u_array.g_bank[bank].g_way[way].g_column[column].u_ram.g_array.storage[row];
                  sf_scan_missing[set][way][column] = 1'b0;
                end else begin
                  sf_scan_missing[set][way][column] = 1'b1;
                end
              end
            end
          end
        end
      end
    end
  end

  function automatic sf_view_t sf_word(int set, int way);
    sf_view_t word;
    for (int column = 0; column < SF_COLUMNS; column++)
      word[column*SF_COLUMN_W+:SF_COLUMN_W] = sf_scan_word[set][way][column];
    return word;
  endfunction

  // Set PA[21:10] and tag PA[51:22] of a line address PA[51:6]
  function automatic int line_sf_set(longint line);
    return int'((line >> 4) & 'hfff);
  endfunction

  function automatic logic [29:0] line_sf_tag(longint line);
    return 30'(line >> 16);
  endfunction

  // Sets of every line the model has seen
  function automatic void sf_collect();
    bit wanted[int];
    int lines = cm_sf_lines();
    sf_scan_sets.delete();
    for (int i = 0; i < lines; i++) begin
      longint line;
      int holders, state, owner, presence, set;
      tb_ctx::model(cm_sf_line(i, line, holders, state, owner, presence));
      set = line_sf_set(line);
      if (!wanted.exists(set)) begin
        wanted[set] = 1'b1;
        sf_scan_sets.push_back(set);
      end
    end
  endfunction

  // Codewords of the scanned sets; returns the number of checks, or -1 with the first problem
  function automatic int sf_check_words(output string problem);
    int checks = 0;
    foreach (sf_scan_sets[i])
      for (int way = 0; way < SF_WAYS; way++) begin
        int set = sf_scan_sets[i];
        sf_view_t word = sf_word(set, way);
        for (int column = 0; column < SF_COLUMNS; column++)
          if (sf_scan_missing[set][way][column]) begin
            problem = $sformatf("filter set %0d way %0d column %0d was never written after reset", set, way, column);
            return -1;
          end
        if (word.spare) begin
          problem = $sformatf("filter set %0d way %0d: spare bit set (word %h)", set, way, word);
          return -1;
        end
        // An extended Hamming codeword has even parity over its data and check bits
        if (^{word.ecc, word.tag, word.state, word.owner, word.presence}) begin
          problem = $sformatf("filter set %0d way %0d: odd codeword parity (word %h)", set, way, word);
          return -1;
        end
        checks += 2;
      end
    return checks;
  endfunction

  // Inclusion of every valid copy, one entry per line, and the entry the model expects
  function automatic int sf_check_lines(output string problem);
    int checks = 0;
    int lines = cm_sf_lines();
    for (int i = 0; i < lines; i++) begin
      longint line;
      int holders, state, owner, presence, set, hits, hit_way;
      logic [29:0] tag;
      sf_view_t hit;
      string name;
      tb_ctx::model(cm_sf_line(i, line, holders, state, owner, presence));
      set = line_sf_set(line);
      tag = line_sf_tag(line);
      name = $sformatf("filter line 0x%0h (set %0d)", line, set);
      hits = 0;
      hit_way = -1;
      hit = '0;
      for (int way = 0; way < SF_WAYS; way++) begin
        sf_view_t word = sf_word(set, way);
        if (word.state != 2'(SF_I) && word.tag == tag) begin
          hits++;
          hit_way = way;
          hit = word;
        end
      end
      if (hits > 1) begin
        problem = $sformatf("%s: %0d valid entries", name, hits);
        return -1;
      end
      if (holders != 0 && (hits == 0 || (int'(hit.presence) & holders) != holders)) begin
        problem = $sformatf("%s: inclusion broken, holders 0x%08h, %s", name, holders,
                            hits ? $sformatf("way %0d presence 0x%08h", hit_way, hit.presence) : "no valid entry");
        return -1;
      end
      if (state == SF_I && hits != 0) begin
        problem = $sformatf("%s: way %0d holds %s owner %0d presence 0x%08h, expected no entry", name, hit_way,
                            sf_state_e'(hit.state), hit.owner, hit.presence);
        return -1;
      end
      if (state != SF_I && (hits == 0 || hit.state != 2'(state) || hit.presence != 32'(presence) ||
                            ((state == SF_O || state == SF_U) && hit.owner != 5'(owner)))) begin
        problem = $sformatf("%s: expected %s owner %0d presence 0x%08h, %s", name, sf_state_e'(state), owner,
                            presence, hits ? $sformatf("way %0d holds %s owner %0d presence 0x%08h", hit_way,
                                                      sf_state_e'(hit.state), hit.owner, hit.presence) :
                                             "no valid entry");
        return -1;
      end
      checks += 3;
    end
    return checks;
  endfunction

  // Updates may still be on their way to the macros when the ports go quiet, so a
  // mismatch is read again a few times before it fails the test.
  always @(posedge clk) begin
    case (sf_phase)
      0: if (tif.sf_check_req != tif.sf_check_done) begin
        sf_tries = 0;
        sf_collect();
        sf_scan_go <= 1'b1;
        sf_phase <= 1;
      end
      1: begin
        sf_scan_go <= 1'b0;
        sf_phase <= 2;
      end
      2: begin
        string problem;
        int words, lines;
        words = sf_check_words(problem);
        lines = words < 0 ? -1 : sf_check_lines(problem);
        sf_tries++;
        if (lines >= 0) begin
          tb_ctx::checks += words + lines;
          tif.sf_check_done <= tif.sf_check_req;
          sf_phase <= 0;
        end else if (sf_tries >= SF_SETTLE_TRIES) begin
          tb_ctx::fail($sformatf("filter checkpoint, %0d cycles after the ports went quiet: %s",
                                 sf_tries * SF_SETTLE_GAP, problem));
        end else begin
          sf_wait = SF_SETTLE_GAP;
          sf_phase <= 3;
        end
      end
      default: begin
        sf_wait--;
        if (sf_wait == 0) begin
          sf_scan_go <= 1'b1;
          sf_phase <= 1;
        end
      end
    endcase
  end

  // ------------------------------------------------------------------
  // Filter RAM error injection

  // Two bits of one way flip: tag bit 29 (word bit 68) and presence bit 5. The entry no longer
  // hits, the codeword keeps even parity for the checkpoint, and the next lookup in the set
  // finds a double error. The top tag bit is clear in every line the tests use, so the damaged
  // tag never aliases another line of the set.
  localparam int FLIP_TAG_BIT = 68;
  localparam int FLIP_PRESENCE_BIT = 5;

  int sf_flip_phase = 0;
  bit sf_flip_peek = 1'b0;
  bit sf_flip_go = 1'b0;
  int sf_flip_target = -1;
  logic [SF_COLUMN_W-1:0] sf_flip_word[SF_WAYS][SF_COLUMNS];

  for (genvar bank = 0; bank < SF_BANKS; bank++) begin : g_flip_bank
    for (genvar way = 0; way < SF_WAYS; way++) begin : g_flip_way
      for (genvar column = 0; column < SF_COLUMNS; column++) begin : g_flip_column
        always @(posedge clk) begin
          sf_row_t row;
          row = sf_row_t'(tif.sf_flip_set >> 1);
          if (tif.sf_flip_set % SF_BANKS == bank) begin
            if (sf_flip_peek)
              sf_flip_word[way][column] =
                  dut.u_filter_side.u_sf.u_array.g_bank[bank].g_way[way].g_column[column].u_ram.g_array.storage[row];
            if (sf_flip_go && sf_flip_target == way) begin
              if (column == FLIP_TAG_BIT / SF_COLUMN_W)
                dut.u_filter_side.u_sf.u_array.g_bank[bank].g_way[way].g_column[column].u_ram.g_array.sim_flip_bit(
                    row, 6'(FLIP_TAG_BIT % SF_COLUMN_W));
              if (column == FLIP_PRESENCE_BIT / SF_COLUMN_W)
                dut.u_filter_side.u_sf.u_array.g_bank[bank].g_way[way].g_column[column].u_ram.g_array.sim_flip_bit(
                    row, 6'(FLIP_PRESENCE_BIT % SF_COLUMN_W));
            end
          end
        end
      end
    end
  end

  // The way that holds the line, or the first free way when no line is given
  function automatic int sf_flip_choose(longint line);
    for (int way = 0; way < SF_WAYS; way++) begin
      sf_view_t word;
      for (int column = 0; column < SF_COLUMNS; column++)
        word[column*SF_COLUMN_W+:SF_COLUMN_W] = sf_flip_word[way][column];
      if (line >= 0 && word.state != 2'(SF_I) && word.tag == line_sf_tag(line)) return way;
      if (line < 0 && word.state == 2'(SF_I)) return way;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    case (sf_flip_phase)
      0: if (tif.sf_flip_req != tif.sf_flip_done) begin
        sf_flip_peek <= 1'b1;
        sf_flip_phase <= 1;
      end
      1: begin
        sf_flip_peek <= 1'b0;
        sf_flip_phase <= 2;
      end
      2: begin
        sf_flip_target = sf_flip_choose(tif.sf_flip_line);
        tif.sf_flip_way <= sf_flip_target;
        sf_flip_go <= sf_flip_target >= 0;
        sf_flip_phase <= 3;
      end
      3: begin
        sf_flip_go <= 1'b0;
        sf_flip_phase <= 4;
      end
      default: begin
        tif.sf_flip_done <= tif.sf_flip_req;
        sf_flip_phase <= 0;
      end
    endcase
  end

  // The slice's reset registers power up at random like every other flop, so
  // its assertions check random state until the reset input has reached the
  // logic. They are held off for those first cycles of reset.
  initial begin
    $assertoff;
    repeat (RESET_LATENCY + 1) @(negedge clk);
    $asserton;
  end

  initial begin
    string name;
    int unsigned seed;
    if (!$value$plusargs("test=%s", name)) $fatal(1, "no +test=<name> given");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    tb_ctx::test = name;
    tb_ctx::seed = seed;
    tb_ctx::variant = MEM_PORT_SEL != 0 ? "AXI" : "MESH";
    tb_ctx::trace = $test$plusargs("trace");
    tb_rng::seed(seed);
    cm_setup(HOME_NID, SN_NID, RN_BASE, SLICE_ID, int'(seed));
    cm_axi_build(MEM_PORT_SEL != 0);
    env = new(MEM_PORT_SEL != 0);
    tests = new(tif, env);
    tests.run(name);
  end

endmodule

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

  always #1 clk = ~clk;

  // The AXI build stops here, ahead of the design's own time-zero check, so the reason is ours
  initial begin
    string name;
    if (MEM_PORT_SEL != 0) begin
      if (!$value$plusargs("test=%s", name)) name = "";
      if (!$value$plusargs("seed=%d", tb_ctx::seed)) tb_ctx::seed = 1;
      tb_ctx::test = name;
      if (name == "partition_flood")
        tb_ctx::fail("partition_flood needs the AXI memory port and the bandwidth regulator, and neither is built yet");
      tb_ctx::fail("the AXI memory port is not built yet; run the MESH variant");
    end
  end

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
    .o_axi_awsize(),
    .o_axi_awburst(),
    .o_axi_awcache(),
    .o_axi_awprot(),
    .o_axi_awqos(),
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
    .o_axi_arsize(),
    .o_axi_arburst(),
    .o_axi_arcache(),
    .o_axi_arprot(),
    .o_axi_arqos(),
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

  // Models run on the rising edge and see the outputs from before it
  always @(posedge clk) begin
    dut_in_t next_in;
    axi_in_t next_axi;
    tb_ctx::cycle++;
    if (env != null) begin
      env.step(dout, !rst_prev, !rst_n, next_in);
      din <= next_in;
      if (MEM_PORT_SEL != 0) begin
        if (!rst_prev) env.axi.reset();
        else begin
          env.axi.step(aout, next_axi);
          ain <= next_axi;
        end
      end
    end
    rst_prev <= rst_n;

    if (env != null) case (apb_state)
      0: if (env.apb_ops.size() != 0 && (rst_n || env.apb_start_in_reset)) begin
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
          apb_res_t r;
          r.rdata = apb_prdata;
          r.slverr = apb_pslverr;
          r.wait_cycles = apb_wait;
          env.apb_results.push_back(r);
          void'(env.apb_ops.pop_front());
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

  tb_if tif ();
  tb_tests tests;

  assign tif.clk = clk;
  assign tif.irq = irq;
  assign rst_n = tif.rst_n;

  initial begin
    string name;
    int unsigned seed = 1;
    if (!$value$plusargs("test=%s", name)) $fatal(1, "no +test=<name> given");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    tb_ctx::test = name;
    tb_ctx::seed = seed;
    tb_ctx::variant = MEM_PORT_SEL != 0 ? "AXI" : "MESH";
    tb_ctx::trace = $test$plusargs("trace");
    tb_rng::seed(seed);
    cm_setup(HOME_NID, SN_NID, RN_BASE, SLICE_ID, int'(seed));
    env = new(MEM_PORT_SEL != 0);
    tests = new(tif, env);
    tests.run(name);
  end

endmodule

// Gate-level check of the synthesized netlist, started from X
`timescale 1ns / 1ps

module ahn_gates_tb;

  // Flit widths and field positions of the Flit formats section of the
  // Interface chapter
  localparam integer REQ_W = 136;
  localparam integer RSP_W = 64;
  localparam integer SNP_W = 105;
  localparam integer DAT_W = 354;

  // Straps
  localparam [7:0] HOME_NID = 8'h80;
  localparam [7:0] SN_NID = 8'h90;
  localparam [7:0] RN_BASE = 8'h10;
  localparam [3:0] SLICE = 4'h5;

  // Encodings
  localparam [6:0] REQ_READ_SHARED = 7'h01;
  localparam [6:0] REQ_READ_NO_SNP = 7'h04;
  localparam [6:0] REQ_READ_UNIQUE = 7'h05;
  localparam [6:0] REQ_WRITE_UNIQUE_FULL = 7'h13;
  localparam [6:0] REQ_WRITE_NO_SNP_FULL = 7'h17;
  localparam [4:0] RSP_COMP_ACK = 5'h02;
  localparam [4:0] RSP_RETRY_ACK = 5'h03;
  localparam [4:0] RSP_COMP = 5'h04;
  localparam [4:0] RSP_DBID_RESP = 5'h06;
  localparam [4:0] RSP_PCRD_GRANT = 5'h07;
  localparam [4:0] RSP_SNP_RESP_FWDED = 5'h09;
  localparam [4:0] SNP_SHARED_FWD = 5'h11;
  localparam [2:0] RESP_SC = 3'b001;
  localparam [2:0] RESP_UC = 3'b010;
  localparam [2:0] RESP_SD = 3'b011;
  localparam [2:0] RESP_I_PD = 3'b100;
  localparam [3:0] DAT_SNP_RESP_DATA = 4'h1;
  localparam [3:0] DAT_NON_COPY_BACK_WR_DATA = 4'h3;
  localparam [3:0] DAT_COMP_DATA = 4'h4;

  // One line of this slice, PA[9:6] = SLICE
  localparam [51:0] LINE_ADDR = 52'h0_0123_4567_8940;
  localparam [51:0] WRITE_ADDR = 52'h0_0123_4567_9940;
  localparam [51:0] RETRY_ADDR_FIRST = 52'h0_0123_4567_A940;
  localparam [51:0] RETRY_ADDR_SECOND = 52'h0_0123_4567_B940;
  localparam [51:0] RETRY_ADDR_AFTER = 52'h0_0123_4567_C940;
  localparam [51:0] DIRTY_ADDR = 52'h0_0123_4567_D940;
  localparam [51:0] FORWARD_ADDR = 52'h0_0123_4567_E940;
  localparam [51:0] UNIQUE_WRITE_ADDR = 52'h0_0123_4567_F940;

  // Subordinate's own write ID and the partition squeezed for the retry
  localparam [11:0] SN_DBID = 12'h3A5;
  localparam [3:0] RETRY_PART = 4'd1;
  localparam [11:0] RETRY_QUOTA_MAX = 12'h040 + 12'd4 * RETRY_PART;

  // Cycle limits
  localparam integer RESET_CYCLES = 8;
  // Registers between i_rst_n and the logic, as in the Reset section
  localparam integer RESET_STAGES = 2;
  localparam integer CREDIT_WAIT = 5000;
  localparam integer REPLY_WAIT = 200;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  // Inputs
  reg rxreq_valid = 1'b0;
  reg [REQ_W-1:0] rxreq_flit = '0;
  reg rxrsp_valid = 1'b0;
  reg [RSP_W-1:0] rxrsp_flit = '0;
  reg rxdat_valid = 1'b0;
  reg [DAT_W-1:0] rxdat_flit = '0;
  reg txreq_lcrdv = 1'b0;
  reg txrsp_lcrdv = 1'b0;
  reg txsnp_lcrdv = 1'b0;
  reg txdat_lcrdv = 1'b0;
  reg apb_psel = 1'b0;
  reg apb_penable = 1'b0;
  reg apb_pwrite = 1'b0;
  reg [11:0] apb_paddr = '0;
  reg [31:0] apb_pwdata = '0;
  reg [3:0] apb_pstrb = '0;

  // Outputs
  wire rxreq_lcrdv;
  wire rxrsp_lcrdv;
  wire rxdat_lcrdv;
  wire txreq_valid;
  wire [REQ_W-1:0] txreq_flit;
  wire txrsp_valid;
  wire [RSP_W-1:0] txrsp_flit;
  wire txsnp_valid;
  wire [SNP_W-1:0] txsnp_flit;
  wire txdat_valid;
  wire [DAT_W-1:0] txdat_flit;
  wire axi_awvalid;
  wire axi_wvalid;
  wire axi_bready;
  wire axi_arvalid;
  wire axi_rready;
  wire apb_pready;
  wire [31:0] apb_prdata;
  wire apb_pslverr;
  wire irq;

  ahn_top u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_home_nid   (HOME_NID),
      .i_slice_id   (SLICE),
      .i_sn_nid     (SN_NID),
      .i_rn_base    (RN_BASE),
      .i_rxreq_valid(rxreq_valid),
      .i_rxreq_flit (rxreq_flit),
      .o_rxreq_lcrdv(rxreq_lcrdv),
      .i_rxrsp_valid(rxrsp_valid),
      .i_rxrsp_flit (rxrsp_flit),
      .o_rxrsp_lcrdv(rxrsp_lcrdv),
      .i_rxdat_valid(rxdat_valid),
      .i_rxdat_flit (rxdat_flit),
      .o_rxdat_lcrdv(rxdat_lcrdv),
      .o_txreq_valid(txreq_valid),
      .o_txreq_flit (txreq_flit),
      .i_txreq_lcrdv(txreq_lcrdv),
      .o_txrsp_valid(txrsp_valid),
      .o_txrsp_flit (txrsp_flit),
      .i_txrsp_lcrdv(txrsp_lcrdv),
      .o_txsnp_valid(txsnp_valid),
      .o_txsnp_flit (txsnp_flit),
      .i_txsnp_lcrdv(txsnp_lcrdv),
      .o_txdat_valid(txdat_valid),
      .o_txdat_flit (txdat_flit),
      .i_txdat_lcrdv(txdat_lcrdv),
      .o_axi_awvalid(axi_awvalid),
      .i_axi_awready(1'b0),
      .o_axi_awid   (),
      .o_axi_awaddr (),
      .o_axi_awlen  (),
      .o_axi_awsize (),
      .o_axi_awburst(),
      .o_axi_awcache(),
      .o_axi_awprot (),
      .o_axi_awqos  (),
      .o_axi_wvalid (axi_wvalid),
      .i_axi_wready (1'b0),
      .o_axi_wdata  (),
      .o_axi_wstrb  (),
      .o_axi_wlast  (),
      .i_axi_bvalid (1'b0),
      .o_axi_bready (axi_bready),
      .i_axi_bid    (5'd0),
      .i_axi_bresp  (2'd0),
      .o_axi_arvalid(axi_arvalid),
      .i_axi_arready(1'b0),
      .o_axi_arid   (),
      .o_axi_araddr (),
      .o_axi_arlen  (),
      .o_axi_arsize (),
      .o_axi_arburst(),
      .o_axi_arcache(),
      .o_axi_arprot (),
      .o_axi_arqos  (),
      .i_axi_rvalid (1'b0),
      .o_axi_rready (axi_rready),
      .i_axi_rid    (6'd0),
      .i_axi_rdata  (256'd0),
      .i_axi_rresp  (2'd0),
      .i_axi_rlast  (1'b0),
      .i_apb_psel   (apb_psel),
      .i_apb_penable(apb_penable),
      .i_apb_pwrite (apb_pwrite),
      .i_apb_paddr  (apb_paddr),
      .i_apb_pwdata (apb_pwdata),
      .i_apb_pstrb  (apb_pstrb),
      .i_apb_pprot  (3'd0),
      .o_apb_pready (apb_pready),
      .o_apb_prdata (apb_prdata),
      .o_apb_pslverr(apb_pslverr),
      .o_irq        (irq)
  );

  always #1 clk = !clk;

  // Control outputs
  wire [14:0] control = {
    rxreq_lcrdv,
    rxrsp_lcrdv,
    rxdat_lcrdv,
    txreq_valid,
    txrsp_valid,
    txsnp_valid,
    txdat_valid,
    axi_awvalid,
    axi_wvalid,
    axi_bready,
    axi_arvalid,
    axi_rready,
    apb_pready,
    apb_pslverr,
    irq
  };

  integer errors = 0;
  // Cycle 0 is the first cycle after reset, as in the Reset section, which
  // is the edge at which the logic first samples its reset high
  integer cycle = -1 - RESET_STAGES;
  integer rxreq_credits = 0;
  integer rxrsp_credits = 0;
  integer rxdat_credits = 0;
  // Credits held before this edge's pulse. A sender spends only these, so a
  // flit never goes out in the cycle its credit returns, whichever process
  // runs first at the falling edge.
  integer rxreq_usable = 0;
  integer rxrsp_usable = 0;
  integer rxdat_usable = 0;
  reg checking = 1'b0;

  task automatic fail(input string text);
    begin
      $display("gates: FAIL cycle %0d: %s", cycle, text);
      errors = errors + 1;
    end
  endtask

  // Outputs are sampled at the falling edge, half a cycle after they change.
  // After reset every control output must be known in every cycle, and no
  // flit may be sent that the steps below do not expect.
  reg expect_txreq = 1'b0;
  reg expect_txsnp = 1'b0;
  reg expect_txrsp = 1'b0;
  reg expect_txdat = 1'b0;

  // TX flits seen since reset
  localparam integer LOG_DEPTH = 32;
  reg [REQ_W-1:0] txreq_log[0:LOG_DEPTH-1];
  reg [RSP_W-1:0] txrsp_log[0:LOG_DEPTH-1];
  reg [SNP_W-1:0] txsnp_log[0:LOG_DEPTH-1];
  reg [DAT_W-1:0] txdat_log[0:LOG_DEPTH-1];
  integer txreq_count = 0;
  integer txrsp_count = 0;
  integer txsnp_count = 0;
  integer txdat_count = 0;

  task automatic check_known(input reg value, input string name);
    if (value !== 1'b0 && value !== 1'b1) fail($sformatf("%s is %b", name, value));
  endtask

  always @(negedge clk) begin
    if (checking) begin
      if (^control === 1'bx) begin
        $display("gates: FAIL cycle %0d: control outputs %b", cycle, control);
        errors = errors + 1;
      end
      rxreq_usable = rxreq_credits;
      rxrsp_usable = rxrsp_credits;
      rxdat_usable = rxdat_credits;
      if (rxreq_lcrdv === 1'b1) rxreq_credits = rxreq_credits + 1;
      if (rxrsp_lcrdv === 1'b1) rxrsp_credits = rxrsp_credits + 1;
      if (rxdat_lcrdv === 1'b1) rxdat_credits = rxdat_credits + 1;
      if (txrsp_valid === 1'b1 && !expect_txrsp) fail("unexpected TXRSP flit");
      if (txdat_valid === 1'b1 && !expect_txdat) fail("unexpected TXDAT flit");
      if (txreq_valid === 1'b1 && !expect_txreq) fail("unexpected TXREQ flit");
      if (txsnp_valid === 1'b1 && !expect_txsnp) fail("unexpected TXSNP flit");
      if (irq === 1'b1) fail("interrupt raised");

      // Each control output by name
      check_known(rxreq_lcrdv, "o_rxreq_lcrdv");
      check_known(rxrsp_lcrdv, "o_rxrsp_lcrdv");
      check_known(rxdat_lcrdv, "o_rxdat_lcrdv");
      check_known(txreq_valid, "o_txreq_valid");
      check_known(txrsp_valid, "o_txrsp_valid");
      check_known(txsnp_valid, "o_txsnp_valid");
      check_known(txdat_valid, "o_txdat_valid");
      check_known(axi_awvalid, "o_axi_awvalid");
      check_known(axi_wvalid, "o_axi_wvalid");
      check_known(axi_bready, "o_axi_bready");
      check_known(axi_arvalid, "o_axi_arvalid");
      check_known(axi_rready, "o_axi_rready");
      check_known(apb_pready, "o_apb_pready");
      check_known(apb_pslverr, "o_apb_pslverr");
      check_known(irq, "o_irq");

      // Flit log
      if (txreq_valid === 1'b1 && txreq_count < LOG_DEPTH) txreq_log[txreq_count] = txreq_flit;
      if (txrsp_valid === 1'b1 && txrsp_count < LOG_DEPTH) txrsp_log[txrsp_count] = txrsp_flit;
      if (txsnp_valid === 1'b1 && txsnp_count < LOG_DEPTH) txsnp_log[txsnp_count] = txsnp_flit;
      if (txdat_valid === 1'b1 && txdat_count < LOG_DEPTH) txdat_log[txdat_count] = txdat_flit;
      if (txreq_valid === 1'b1) txreq_count = txreq_count + 1;
      if (txrsp_valid === 1'b1) txrsp_count = txrsp_count + 1;
      if (txsnp_valid === 1'b1) txsnp_count = txsnp_count + 1;
      if (txdat_valid === 1'b1) txdat_count = txdat_count + 1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) cycle <= cycle + 1;
  end

  // Flits
  function automatic [REQ_W-1:0] request(input [7:0] source, input [11:0] txn_id,
                                         input [6:0] opcode, input [51:0] address);
    request = {
      4'd0,  // qos, class 0
      8'd0,  // tgt_id
      source,
      txn_id,
      8'd0,  // return_nid
      12'd0,  // return_txn_id
      3'd0,  // return_resp
      opcode,
      3'd6,  // size
      address,
      4'd0,  // part_id
      1'b1,  // allow_retry
      2'd0,  // pcrd_type
      1'b1,  // exp_comp_ack
      1'b0,  // excl
      1'b0,  // snoop_me
      1'b0,  // stash_nid_valid
      8'd0  // stash_nid
    };
  endfunction

  function automatic [RSP_W-1:0] response(input [7:0] source, input [11:0] txn_id,
                                          input [4:0] opcode, input [2:0] resp,
                                          input [2:0] fwd_state);
    response = {
      4'd0,  // qos
      HOME_NID,
      source,
      txn_id,
      opcode,
      2'b00,  // resp_err
      resp,
      fwd_state,
      1'b0,  // data_pull
      12'd0,  // dbid
      2'd0,  // pcrd_type
      4'd0  // part_id
    };
  endfunction

  function automatic [RSP_W-1:0] subordinate_response(input [11:0] txn_id, input [4:0] opcode,
                                                      input [11:0] dbid);
    subordinate_response = {
      4'd0,  // qos
      HOME_NID,
      SN_NID,
      txn_id,
      opcode,
      2'b00,  // resp_err
      3'd0,  // resp
      3'd0,  // fwd_state
      1'b0,  // data_pull
      dbid,
      2'd0,  // pcrd_type
      4'd0  // part_id
    };
  endfunction

  // Full beat, every byte enabled
  function automatic [DAT_W-1:0] data_beat(input [7:0] source, input [11:0] txn_id,
                                           input [3:0] opcode, input [2:0] resp,
                                           input [1:0] data_id, input [255:0] data);
    data_beat = {
      4'd0,  // qos
      HOME_NID,
      source,
      txn_id,
      8'd0,  // home_nid
      opcode,
      2'b00,  // resp_err
      resp,
      3'd0,  // fwd_state
      12'd0,  // dbid
      data_id,
      32'hFFFF_FFFF,
      data
    };
  endfunction

  // Beat of a test line, every 32-bit word different
  function automatic [255:0] line_beat(input [31:0] seed, input integer beat);
    for (integer word = 0; word < 8; word++) begin
      line_beat[32*word+:32] = seed + 8 * beat + word;
    end
  endfunction

  // Drive for one cycle from the falling edge
  task automatic send_request(input [REQ_W-1:0] flit);
    integer waited;
    begin
      waited = 0;
      while (rxreq_usable == 0 && waited < CREDIT_WAIT) begin
        @(negedge clk);
        #0.1;
        waited = waited + 1;
      end
      if (rxreq_usable == 0) fail("no RXREQ credit");
      rxreq_credits = rxreq_credits - 1;
      rxreq_usable = rxreq_usable - 1;
      rxreq_valid = 1'b1;
      rxreq_flit  = flit;
      @(negedge clk);
      rxreq_valid = 1'b0;
    end
  endtask

  task automatic send_response(input [RSP_W-1:0] flit);
    integer waited;
    begin
      waited = 0;
      while (rxrsp_usable == 0 && waited < CREDIT_WAIT) begin
        @(negedge clk);
        #0.1;
        waited = waited + 1;
      end
      if (rxrsp_usable == 0) fail("no RXRSP credit");
      rxrsp_credits = rxrsp_credits - 1;
      rxrsp_usable = rxrsp_usable - 1;
      rxrsp_valid = 1'b1;
      rxrsp_flit  = flit;
      @(negedge clk);
      rxrsp_valid = 1'b0;
    end
  endtask

  task automatic send_data(input [DAT_W-1:0] flit);
    integer waited;
    begin
      waited = 0;
      while (rxdat_usable == 0 && waited < CREDIT_WAIT) begin
        @(negedge clk);
        #0.1;
        waited = waited + 1;
      end
      if (rxdat_usable == 0) fail("no RXDAT credit");
      rxdat_credits = rxdat_credits - 1;
      rxdat_usable = rxdat_usable - 1;
      rxdat_valid = 1'b1;
      rxdat_flit  = flit;
      @(negedge clk);
      rxdat_valid = 1'b0;
    end
  endtask

  task automatic apb_write(input [11:0] address, input [31:0] value);
    begin
      apb_psel   = 1'b1;
      apb_pwrite = 1'b1;
      apb_paddr  = address;
      apb_pwdata = value;
      apb_pstrb  = 4'hF;
      @(negedge clk);
      apb_penable = 1'b1;
      #0.1;
      if (apb_pready !== 1'b1) fail("PREADY low in a write's access phase");
      if (apb_pslverr !== 1'b0) fail($sformatf("PSLVERR on a write of 0x%0h to 0x%03h", value, address));
      @(negedge clk);
      apb_psel = 1'b0;
      apb_penable = 1'b0;
      apb_pwrite = 1'b0;
      apb_pstrb = 4'h0;
    end
  endtask

  // One lcrdv pulse per cycle on every TX channel
  task automatic give_tx_credits(input integer count);
    begin
      txreq_lcrdv = 1'b1;
      txrsp_lcrdv = 1'b1;
      txsnp_lcrdv = 1'b1;
      txdat_lcrdv = 1'b1;
      repeat (count) @(negedge clk);
      txreq_lcrdv = 1'b0;
      txrsp_lcrdv = 1'b0;
      txsnp_lcrdv = 1'b0;
      txdat_lcrdv = 1'b0;
    end
  endtask

  // Wait until a channel has sent more than count flits since reset
  task automatic wait_count(input integer channel, input integer count, output reg seen);
    integer waited;
    begin
      seen   = 1'b0;
      waited = 0;
      while (!seen && waited < REPLY_WAIT) begin
        @(negedge clk);
        #0.1;
        case (channel)
          0: seen = txreq_count > count;
          1: seen = txsnp_count > count;
          2: seen = txrsp_count > count;
          default: seen = txdat_count > count;
        endcase
        waited = waited + 1;
      end
    end
  endtask

  // Field checks of home flits
  task automatic check_txreq(input [REQ_W-1:0] flit, input [6:0] opcode, input [51:0] address,
                             input [3:0] part, input string name);
    begin
      if (flit[135:132] !== 4'd0) fail({name, " QoS"});
      if (flit[131:124] !== SN_NID) fail({name, " TgtID"});
      if (flit[123:116] !== HOME_NID) fail({name, " SrcID"});
      if (^flit[115:104] === 1'bx) fail({name, " TxnID unknown"});
      if (flit[80:74] !== opcode) fail({name, " opcode"});
      if (flit[73:71] !== 3'd6) fail({name, " Size"});
      if (flit[70:19] !== address) fail({name, " address"});
      if (flit[18:15] !== part) fail({name, " PartID"});
      if (flit[14] !== 1'b0) fail({name, " AllowRetry"});
      if (flit[11] !== 1'b0) fail({name, " ExpCompAck"});
    end
  endtask

  task automatic check_dmt_read(input [REQ_W-1:0] flit, input [7:0] requester,
                                input [11:0] txn_id, input [51:0] address, input [3:0] part,
                                input string name);
    begin
      check_txreq(flit, REQ_READ_NO_SNP, address, part, name);
      if (flit[103:96] !== requester) fail({name, " ReturnNID"});
      if (flit[95:84] !== txn_id) fail({name, " ReturnTxnID"});
      if (flit[83:81] !== RESP_UC) fail({name, " ReturnResp"});
    end
  endtask

  task automatic check_txrsp(input [RSP_W-1:0] flit, input [7:0] target, input [11:0] txn_id,
                             input [4:0] opcode, input string name);
    begin
      if (flit[63:60] !== 4'd0) fail({name, " QoS"});
      if (flit[59:52] !== target) fail({name, " TgtID"});
      if (flit[51:44] !== HOME_NID) fail({name, " SrcID"});
      if (flit[43:32] !== txn_id) fail({name, " TxnID"});
      if (flit[31:27] !== opcode) fail({name, " opcode"});
      if (flit[26:25] !== 2'b00) fail({name, " RespErr"});
    end
  endtask

  // Both beats of one transfer among the TXDAT flits from index first on
  task automatic check_transfer(input integer first, input integer count, input [7:0] target,
                                input [11:0] txn_id, input [3:0] opcode, input [31:0] seed,
                                input string name);
    reg [DAT_W-1:0] flit;
    reg [1:0] data_ids;
    integer beats;
    begin
      beats = 0;
      data_ids = 2'b00;
      for (integer index = first; index < first + count && index < LOG_DEPTH; index++) begin
        flit = txdat_log[index];
        if (flit[313:310] === opcode && flit[349:342] === target) begin
          beats = beats + 1;
          if (flit[353:350] !== 4'd0) fail({name, " QoS"});
          if (flit[341:334] !== HOME_NID) fail({name, " SrcID"});
          if (flit[333:322] !== txn_id) fail({name, " TxnID"});
          if (flit[309:308] !== 2'b00) fail({name, " RespErr"});
          if (flit[289] !== 1'b0 || ^flit[288] === 1'bx) begin
            fail({name, " DataID"});
          end else begin
            data_ids[flit[288]] = 1'b1;
            if (flit[287:256] !== 32'hFFFF_FFFF) fail({name, " BE"});
            if (flit[255:0] !== line_beat(seed, flit[288])) begin
              fail($sformatf("%s data of beat %0d", name, flit[288]));
            end
          end
        end
      end
      if (beats != 2 || data_ids != 2'b11) begin
        fail($sformatf("%s in %0d beats, DataIDs seen %b", name, beats, data_ids));
      end
    end
  endtask

  // Wait for a valid, sampled at the falling edge
  task automatic wait_valid(input integer channel, output reg seen);
    integer waited;
    begin
      seen   = 1'b0;
      waited = 0;
      while (!seen && waited < REPLY_WAIT) begin
        @(negedge clk);
        #0.1;
        seen   = (channel == 0) ? (txreq_valid === 1'b1) : (txsnp_valid === 1'b1);
        waited = waited + 1;
      end
    end
  endtask

  reg seen;
  reg [11:0] read_id;
  reg [11:0] snoop_id;
  reg [11:0] write_id;
  reg [11:0] memory_id;
  reg [REQ_W-1:0] flit;
  reg [REQ_W-1:0] retried;
  integer first_request;
  integer first_response;
  integer first_snoop;
  integer first_data;

  // Flits sent since the counts were marked
  task automatic mark_counts;
    begin
      first_request  = txreq_count;
      first_response = txrsp_count;
      first_snoop    = txsnp_count;
      first_data     = txdat_count;
    end
  endtask

  task automatic check_counts(input integer requests, input integer responses,
                              input integer snoops, input integer beats, input string name);
    begin
      if (txreq_count - first_request != requests ||
          txrsp_count - first_response != responses ||
          txsnp_count - first_snoop != snoops ||
          txdat_count - first_data != beats) begin
        fail($sformatf("%s sent %0d TXREQ, %0d TXRSP, %0d TXSNP and %0d TXDAT flits, not %0d, %0d, %0d and %0d",
                       name, txreq_count - first_request, txrsp_count - first_response,
                       txsnp_count - first_snoop, txdat_count - first_data, requests,
                       responses, snoops, beats));
      end
    end
  endtask

  initial begin
    if ($test$plusargs("dump")) begin
      $dumpfile("ahn_gates.vcd");
      $dumpvars(0, ahn_gates_tb);
    end

    // Reset
    // The reset stages start at X, so the outputs follow reset only once it
    // has passed them: PREADY, PSLVERR and the interrupt from the third cycle
    // of reset, every other valid, credit return and ready from the fourth.
    for (integer reset_cycle = 1; reset_cycle <= RESET_CYCLES; reset_cycle++) begin
      @(negedge clk);
      if ((reset_cycle >= RESET_STAGES + 1 && control[2:0] !== '0) ||
          (reset_cycle >= RESET_STAGES + 2 && control[14:3] !== '0)) begin
        $display("gates: FAIL in reset cycle %0d: control outputs %b", reset_cycle, control);
        errors = errors + 1;
      end
    end
    rst_n = 1'b1;
    checking = 1'b1;

    // Register read in cycle 0, answered in cycle 1 without wait states
    repeat (RESET_STAGES) @(negedge clk);
    apb_psel  = 1'b1;
    apb_paddr = 12'h080;
    @(negedge clk);
    apb_penable = 1'b1;
    @(negedge clk);
    #0.1;
    if (apb_pready !== 1'b1) fail("PREADY low in the first access cycle");
    if (apb_pslverr !== 1'b0) fail("PSLVERR on CLASS_WEIGHT");
    if (apb_prdata !== 32'h0000_1111) fail("CLASS_WEIGHT is not its reset value 0x1111");
    apb_psel = 1'b0;
    apb_penable = 1'b0;

    // TX credits, two per channel
    repeat (2) begin
      txreq_lcrdv = 1'b1;
      txrsp_lcrdv = 1'b1;
      txsnp_lcrdv = 1'b1;
      txdat_lcrdv = 1'b1;
      @(negedge clk);
      txreq_lcrdv = 1'b0;
      txrsp_lcrdv = 1'b0;
      txsnp_lcrdv = 1'b0;
      txdat_lcrdv = 1'b0;
      @(negedge clk);
    end

    // ReadShared from requester 0 misses the filter: DMT read UC
    expect_txreq = 1'b1;
    send_request(request(RN_BASE, 12'h123, REQ_READ_SHARED, LINE_ADDR));
    wait_valid(0, seen);
    if (!seen) begin
      fail("no ReadNoSnp on TXREQ");
    end else begin
      read_id = txreq_flit[115:104];
      $display("gates: ReadNoSnp on TXREQ in cycle %0d, home ID %0d", cycle, read_id);
      if (txreq_flit[135:132] !== 4'd0) fail("ReadNoSnp QoS");
      if (txreq_flit[131:124] !== SN_NID) fail("ReadNoSnp TgtID");
      if (txreq_flit[123:116] !== HOME_NID) fail("ReadNoSnp SrcID");
      if (^read_id === 1'bx) fail("ReadNoSnp TxnID unknown");
      if (txreq_flit[103:96] !== RN_BASE) fail("ReadNoSnp ReturnNID");
      if (txreq_flit[95:84] !== 12'h123) fail("ReadNoSnp ReturnTxnID");
      if (txreq_flit[83:81] !== RESP_UC) fail("ReadNoSnp ReturnResp");
      if (txreq_flit[80:74] !== REQ_READ_NO_SNP) fail("ReadNoSnp opcode");
      if (txreq_flit[73:71] !== 3'd6) fail("ReadNoSnp Size");
      if (txreq_flit[70:19] !== LINE_ADDR) fail("ReadNoSnp address");
      if (txreq_flit[18:15] !== 4'd0) fail("ReadNoSnp PartID");
      if (txreq_flit[14] !== 1'b0) fail("ReadNoSnp AllowRetry");
      if (txreq_flit[11] !== 1'b0) fail("ReadNoSnp ExpCompAck");
    end
    @(negedge clk);
    expect_txreq = 1'b0;

    // The subordinate's CompData goes to the requester, which acknowledges
    // it with the home ID as TxnID
    repeat (4) @(negedge clk);
    send_response(response(RN_BASE, read_id, RSP_COMP_ACK, 3'd0, 3'd0));
    repeat (8) @(negedge clk);

    // ReadShared from requester 1 finds requester 0 as owner: SnpSharedFwd
    expect_txsnp = 1'b1;
    send_request(request(RN_BASE + 8'd1, 12'h045, REQ_READ_SHARED, LINE_ADDR));
    wait_valid(1, seen);
    if (!seen) begin
      fail("no SnpSharedFwd on TXSNP");
    end else begin
      snoop_id = txsnp_flit[84:73];
      $display("gates: SnpSharedFwd on TXSNP in cycle %0d, home ID %0d", cycle, snoop_id);
      if (txsnp_flit[104:101] !== 4'd0) fail("SnpSharedFwd QoS");
      if (txsnp_flit[100:93] !== RN_BASE) fail("SnpSharedFwd TgtID");
      if (txsnp_flit[92:85] !== HOME_NID) fail("SnpSharedFwd SrcID");
      if (^snoop_id === 1'bx) fail("SnpSharedFwd TxnID unknown");
      if (txsnp_flit[72:65] !== RN_BASE + 8'd1) fail("SnpSharedFwd FwdNID");
      if (txsnp_flit[64:53] !== 12'h045) fail("SnpSharedFwd FwdTxnID");
      if (txsnp_flit[52:48] !== SNP_SHARED_FWD) fail("SnpSharedFwd opcode");
      if (txsnp_flit[47:2] !== LINE_ADDR[51:6]) fail("SnpSharedFwd address");
      if (txsnp_flit[1] !== 1'b0) fail("SnpSharedFwd DoNotGoToSD");
    end
    @(negedge clk);
    expect_txsnp = 1'b0;

    // Requester 0 forwards CompData_SC and keeps SC, then requester 1
    // acknowledges with the snoop's TxnID
    repeat (4) @(negedge clk);
    send_response(response(RN_BASE, snoop_id, RSP_SNP_RESP_FWDED, RESP_SC, RESP_SC));
    repeat (4) @(negedge clk);
    send_response(response(RN_BASE + 8'd1, snoop_id, RSP_COMP_ACK, 3'd0, 3'd0));

    // From here on every TX flit is logged and counted per step
    repeat (8) @(negedge clk);
    expect_txreq = 1'b1;
    expect_txrsp = 1'b1;
    expect_txsnp = 1'b1;
    expect_txdat = 1'b1;
    give_tx_credits(12);
    @(negedge clk);

    // WriteNoSnpFull from requester 2
    mark_counts();
    send_request(request(RN_BASE + 8'd2, 12'h210, REQ_WRITE_NO_SNP_FULL, WRITE_ADDR));
    wait_count(2, first_response, seen);
    if (!seen) begin
      fail("no DBIDResp for WriteNoSnpFull");
    end else begin
      write_id = txrsp_log[first_response][17:6];
      $display("gates: DBIDResp on TXRSP in cycle %0d, DBID %0d", cycle, write_id);
      check_txrsp(txrsp_log[first_response], RN_BASE + 8'd2, 12'h210, RSP_DBID_RESP, "DBIDResp");
      if (txrsp_log[first_response][24:22] !== 3'd0) fail("DBIDResp Resp");
      if (^write_id === 1'bx) fail("DBIDResp DBID unknown");
    end
    send_data(data_beat(RN_BASE + 8'd2, write_id, DAT_NON_COPY_BACK_WR_DATA, 3'd0, 2'd0,
                        line_beat(32'h5700_0000, 0)));
    send_data(data_beat(RN_BASE + 8'd2, write_id, DAT_NON_COPY_BACK_WR_DATA, 3'd0, 2'd1,
                        line_beat(32'h5700_0000, 1)));

    // Memory write to the subordinate
    wait_count(0, first_request, seen);
    if (!seen) begin
      fail("no WriteNoSnpFull on TXREQ");
    end else begin
      memory_id = txreq_log[first_request][115:104];
      $display("gates: WriteNoSnpFull on TXREQ in cycle %0d, home ID %0d", cycle, memory_id);
      check_txreq(txreq_log[first_request], REQ_WRITE_NO_SNP_FULL, WRITE_ADDR, 4'd0,
                  "WriteNoSnpFull");
    end
    repeat (4) @(negedge clk);
    send_response(subordinate_response(memory_id, RSP_DBID_RESP, SN_DBID));
    wait_count(3, first_data + 1, seen);
    if (!seen) begin
      fail("no write data on TXDAT");
    end else begin
      $display("gates: write data on TXDAT by cycle %0d", cycle);
      check_transfer(first_data, 2, SN_NID, SN_DBID, DAT_NON_COPY_BACK_WR_DATA, 32'h5700_0000,
                     "write data to the subordinate");
    end
    repeat (4) @(negedge clk);
    send_response(subordinate_response(memory_id, RSP_COMP, 12'd0));

    // Comp to the requester once memory has confirmed
    wait_count(2, first_response + 1, seen);
    if (!seen) begin
      fail("no Comp for WriteNoSnpFull");
    end else begin
      $display("gates: Comp on TXRSP in cycle %0d", cycle);
      check_txrsp(txrsp_log[first_response + 1], RN_BASE + 8'd2, 12'h210, RSP_COMP, "Comp");
    end
    repeat (20) @(negedge clk);
    check_counts(1, 2, 0, 2, "WriteNoSnpFull");

    // WriteUniqueFull from requester 3 to a line no one holds, so no snoop
    mark_counts();
    send_request(request(RN_BASE + 8'd3, 12'h220, REQ_WRITE_UNIQUE_FULL, UNIQUE_WRITE_ADDR));
    wait_count(2, first_response, seen);
    if (!seen) begin
      fail("no DBIDResp for WriteUniqueFull");
    end else begin
      write_id = txrsp_log[first_response][17:6];
      $display("gates: DBIDResp for WriteUniqueFull on TXRSP in cycle %0d", cycle);
      check_txrsp(txrsp_log[first_response], RN_BASE + 8'd3, 12'h220, RSP_DBID_RESP,
                  "WriteUniqueFull DBIDResp");
      if (txrsp_log[first_response][24:22] !== 3'd0) fail("WriteUniqueFull DBIDResp Resp");
      if (^write_id === 1'bx) fail("WriteUniqueFull DBIDResp DBID unknown");
    end
    send_data(data_beat(RN_BASE + 8'd3, write_id, DAT_NON_COPY_BACK_WR_DATA, 3'd0, 2'd0,
                        line_beat(32'hF300_0000, 0)));
    send_data(data_beat(RN_BASE + 8'd3, write_id, DAT_NON_COPY_BACK_WR_DATA, 3'd0, 2'd1,
                        line_beat(32'hF300_0000, 1)));
    wait_count(0, first_request, seen);
    if (!seen) begin
      fail("no WriteNoSnpFull for WriteUniqueFull");
    end else begin
      memory_id = txreq_log[first_request][115:104];
      $display("gates: WriteNoSnpFull for WriteUniqueFull on TXREQ in cycle %0d", cycle);
      check_txreq(txreq_log[first_request], REQ_WRITE_NO_SNP_FULL, UNIQUE_WRITE_ADDR, 4'd0,
                  "WriteNoSnpFull for WriteUniqueFull");
    end
    repeat (4) @(negedge clk);
    send_response(subordinate_response(memory_id, RSP_DBID_RESP, SN_DBID));
    wait_count(3, first_data + 1, seen);
    if (!seen) begin
      fail("no write data on TXDAT for WriteUniqueFull");
    end else begin
      check_transfer(first_data, 2, SN_NID, SN_DBID, DAT_NON_COPY_BACK_WR_DATA, 32'hF300_0000,
                     "WriteUniqueFull data to the subordinate");
    end
    repeat (4) @(negedge clk);
    send_response(subordinate_response(memory_id, RSP_COMP, 12'd0));
    wait_count(2, first_response + 1, seen);
    if (!seen) begin
      fail("no Comp for WriteUniqueFull");
    end else begin
      $display("gates: Comp for WriteUniqueFull on TXRSP in cycle %0d", cycle);
      check_txrsp(txrsp_log[first_response + 1], RN_BASE + 8'd3, 12'h220, RSP_COMP,
                  "WriteUniqueFull Comp");
    end
    repeat (20) @(negedge clk);
    check_counts(1, 2, 0, 2, "WriteUniqueFull");

    // Partition 1 is held to one tracker
    apb_write(RETRY_QUOTA_MAX, 32'd1);
    repeat (4) @(negedge clk);

    // Requester 0 takes the partition's only ID and keeps it
    mark_counts();
    flit = request(RN_BASE, 12'h301, REQ_READ_SHARED, RETRY_ADDR_FIRST);
    flit[18:15] = RETRY_PART;
    send_request(flit);
    wait_count(0, first_request, seen);
    if (!seen) begin
      fail("no ReadNoSnp for the first read of partition 1");
    end else begin
      read_id = txreq_log[first_request][115:104];
      $display("gates: ReadNoSnp of partition 1 on TXREQ in cycle %0d, home ID %0d", cycle,
               read_id);
      check_dmt_read(txreq_log[first_request], RN_BASE, 12'h301, RETRY_ADDR_FIRST, RETRY_PART,
                     "first ReadNoSnp of partition 1");
    end

    // Requester 1 is retried
    retried = request(RN_BASE + 8'd1, 12'h302, REQ_READ_SHARED, RETRY_ADDR_SECOND);
    retried[18:15] = RETRY_PART;
    send_request(retried);
    wait_count(2, first_response, seen);
    if (!seen) begin
      fail("no RetryAck");
    end else begin
      $display("gates: RetryAck on TXRSP in cycle %0d", cycle);
      check_txrsp(txrsp_log[first_response], RN_BASE + 8'd1, 12'h302, RSP_RETRY_ACK, "RetryAck");
      if (txrsp_log[first_response][5:4] !== 2'd0) fail("RetryAck PCrdType");
      if (txrsp_log[first_response][3:0] !== RETRY_PART) fail("RetryAck PartID");
    end

    // No grant while the ID is held
    repeat (30) @(negedge clk);
    check_counts(1, 1, 0, 0, "retry before the CompAck");
    send_response(response(RN_BASE, read_id, RSP_COMP_ACK, 3'd0, 3'd0));
    wait_count(2, first_response + 1, seen);
    if (!seen) begin
      fail("no PCrdGrant");
    end else begin
      $display("gates: PCrdGrant on TXRSP in cycle %0d", cycle);
      check_txrsp(txrsp_log[first_response + 1], RN_BASE + 8'd1, 12'd0, RSP_PCRD_GRANT,
                  "PCrdGrant");
      if (txrsp_log[first_response + 1][5:4] !== 2'd0) fail("PCrdGrant PCrdType");
      if (txrsp_log[first_response + 1][3:0] !== RETRY_PART) fail("PCrdGrant PartID");
    end

    // Sent again on the credit
    repeat (4) @(negedge clk);
    retried[14] = 1'b0;
    send_request(retried);
    wait_count(0, first_request + 1, seen);
    if (!seen) begin
      fail("no ReadNoSnp for the credited read");
    end else begin
      read_id = txreq_log[first_request + 1][115:104];
      $display("gates: ReadNoSnp of the credited read on TXREQ in cycle %0d, home ID %0d", cycle,
               read_id);
      check_dmt_read(txreq_log[first_request + 1], RN_BASE + 8'd1, 12'h302, RETRY_ADDR_SECOND,
                     RETRY_PART, "credited ReadNoSnp");
    end
    repeat (4) @(negedge clk);
    send_response(response(RN_BASE + 8'd1, read_id, RSP_COMP_ACK, 3'd0, 3'd0));

    // The credited read has retired when the partition takes a new read
    repeat (20) @(negedge clk);
    flit = request(RN_BASE + 8'd2, 12'h303, REQ_READ_SHARED, RETRY_ADDR_AFTER);
    flit[18:15] = RETRY_PART;
    send_request(flit);
    wait_count(0, first_request + 2, seen);
    if (!seen) begin
      fail("no ReadNoSnp for the read after the credited one");
    end else begin
      read_id = txreq_log[first_request + 2][115:104];
      $display("gates: ReadNoSnp after the credited read on TXREQ in cycle %0d", cycle);
      check_dmt_read(txreq_log[first_request + 2], RN_BASE + 8'd2, 12'h303, RETRY_ADDR_AFTER,
                     RETRY_PART, "ReadNoSnp after the credited read");
    end
    repeat (4) @(negedge clk);
    send_response(response(RN_BASE + 8'd2, read_id, RSP_COMP_ACK, 3'd0, 3'd0));
    repeat (20) @(negedge clk);
    check_counts(3, 2, 0, 0, "retry");
    apb_write(RETRY_QUOTA_MAX, 32'd84);
    repeat (4) @(negedge clk);

    // Requester 2 takes a line unique and dirties it
    mark_counts();
    send_request(request(RN_BASE + 8'd2, 12'h401, REQ_READ_UNIQUE, DIRTY_ADDR));
    wait_count(0, first_request, seen);
    if (!seen) begin
      fail("no ReadNoSnp for ReadUnique");
    end else begin
      read_id = txreq_log[first_request][115:104];
      $display("gates: ReadNoSnp for ReadUnique on TXREQ in cycle %0d", cycle);
      check_dmt_read(txreq_log[first_request], RN_BASE + 8'd2, 12'h401, DIRTY_ADDR, 4'd0,
                     "ReadNoSnp for ReadUnique");
    end
    repeat (4) @(negedge clk);
    send_response(response(RN_BASE + 8'd2, read_id, RSP_COMP_ACK, 3'd0, 3'd0));
    repeat (8) @(negedge clk);

    // ReadShared from requester 3 snoops the owner
    send_request(request(RN_BASE + 8'd3, 12'h402, REQ_READ_SHARED, DIRTY_ADDR));
    wait_count(1, first_snoop, seen);
    if (!seen) begin
      fail("no SnpSharedFwd to the dirty owner");
    end else begin
      snoop_id = txsnp_log[first_snoop][84:73];
      $display("gates: SnpSharedFwd to the dirty owner on TXSNP in cycle %0d, home ID %0d", cycle,
               snoop_id);
      if (txsnp_log[first_snoop][104:101] !== 4'd0) fail("dirty SnpSharedFwd QoS");
      if (txsnp_log[first_snoop][100:93] !== RN_BASE + 8'd2) fail("dirty SnpSharedFwd TgtID");
      if (txsnp_log[first_snoop][92:85] !== HOME_NID) fail("dirty SnpSharedFwd SrcID");
      if (^snoop_id === 1'bx) fail("dirty SnpSharedFwd TxnID unknown");
      if (txsnp_log[first_snoop][72:65] !== RN_BASE + 8'd3) fail("dirty SnpSharedFwd FwdNID");
      if (txsnp_log[first_snoop][64:53] !== 12'h402) fail("dirty SnpSharedFwd FwdTxnID");
      if (txsnp_log[first_snoop][52:48] !== SNP_SHARED_FWD) fail("dirty SnpSharedFwd opcode");
      if (txsnp_log[first_snoop][47:2] !== DIRTY_ADDR[51:6]) fail("dirty SnpSharedFwd address");
    end

    // The owner does not forward and passes its dirty line to the home,
    // which must send it to requester 3 as SC and write it to memory
    repeat (4) @(negedge clk);
    send_data(data_beat(RN_BASE + 8'd2, snoop_id, DAT_SNP_RESP_DATA, RESP_I_PD, 2'd1,
                        line_beat(32'hD100_0000, 1)));
    send_data(data_beat(RN_BASE + 8'd2, snoop_id, DAT_SNP_RESP_DATA, RESP_I_PD, 2'd0,
                        line_beat(32'hD100_0000, 0)));
    wait_count(0, first_request + 1, seen);
    if (!seen) begin
      fail("no WriteNoSnpFull of the dirty line");
    end else begin
      memory_id = txreq_log[first_request + 1][115:104];
      $display("gates: WriteNoSnpFull of the dirty line on TXREQ in cycle %0d", cycle);
      check_txreq(txreq_log[first_request + 1], REQ_WRITE_NO_SNP_FULL, DIRTY_ADDR, 4'd0,
                  "WriteNoSnpFull of the dirty line");
    end
    repeat (4) @(negedge clk);
    send_response(subordinate_response(memory_id, RSP_DBID_RESP, SN_DBID));
    wait_count(3, first_data + 3, seen);
    if (!seen) begin
      fail($sformatf("%0d of 4 TXDAT beats for the dirty line", txdat_count - first_data));
    end else begin
      $display("gates: CompData and write data of the dirty line on TXDAT by cycle %0d", cycle);
      check_transfer(first_data, 4, RN_BASE + 8'd3, 12'h402, DAT_COMP_DATA, 32'hD100_0000,
                     "CompData of the dirty line");
      check_transfer(first_data, 4, SN_NID, SN_DBID, DAT_NON_COPY_BACK_WR_DATA, 32'hD100_0000,
                     "write data of the dirty line");
      for (integer index = first_data; index < first_data + 4; index++) begin
        if (txdat_log[index][313:310] === DAT_COMP_DATA) begin
          if (txdat_log[index][321:314] !== HOME_NID) fail("dirty CompData HomeNID");
          if (txdat_log[index][307:305] !== RESP_SC) fail("dirty CompData Resp");
          if (txdat_log[index][301:290] !== snoop_id) fail("dirty CompData DBID");
        end
      end
    end
    repeat (4) @(negedge clk);
    send_response(subordinate_response(memory_id, RSP_COMP, 12'd0));
    send_response(response(RN_BASE + 8'd3, snoop_id, RSP_COMP_ACK, 3'd0, 3'd0));
    repeat (20) @(negedge clk);
    check_counts(2, 0, 1, 4, "dirty read");

    // Requester 0 takes a second line unique and dirties it
    mark_counts();
    send_request(request(RN_BASE, 12'h501, REQ_READ_UNIQUE, FORWARD_ADDR));
    wait_count(0, first_request, seen);
    if (!seen) begin
      fail("no ReadNoSnp for the second ReadUnique");
    end else begin
      read_id = txreq_log[first_request][115:104];
      check_dmt_read(txreq_log[first_request], RN_BASE, 12'h501, FORWARD_ADDR, 4'd0,
                     "ReadNoSnp for the second ReadUnique");
    end
    repeat (4) @(negedge clk);
    send_response(response(RN_BASE, read_id, RSP_COMP_ACK, 3'd0, 3'd0));
    repeat (8) @(negedge clk);

    // Requester 1 reads it and the owner forwards by DCT, keeping SD
    send_request(request(RN_BASE + 8'd1, 12'h502, REQ_READ_SHARED, FORWARD_ADDR));
    wait_count(1, first_snoop, seen);
    if (!seen) begin
      fail("no SnpSharedFwd for the DCT read");
    end else begin
      snoop_id = txsnp_log[first_snoop][84:73];
      $display("gates: SnpSharedFwd for the DCT read on TXSNP in cycle %0d", cycle);
      if (txsnp_log[first_snoop][100:93] !== RN_BASE) fail("DCT SnpSharedFwd TgtID");
      if (txsnp_log[first_snoop][72:65] !== RN_BASE + 8'd1) fail("DCT SnpSharedFwd FwdNID");
      if (txsnp_log[first_snoop][64:53] !== 12'h502) fail("DCT SnpSharedFwd FwdTxnID");
      if (txsnp_log[first_snoop][52:48] !== SNP_SHARED_FWD) fail("DCT SnpSharedFwd opcode");
      if (txsnp_log[first_snoop][47:2] !== FORWARD_ADDR[51:6]) fail("DCT SnpSharedFwd address");
    end
    repeat (4) @(negedge clk);
    send_response(response(RN_BASE, snoop_id, RSP_SNP_RESP_FWDED, RESP_SD, RESP_SC));
    repeat (4) @(negedge clk);
    send_response(response(RN_BASE + 8'd1, snoop_id, RSP_COMP_ACK, 3'd0, 3'd0));
    repeat (20) @(negedge clk);

    // The line is now O with requester 0 as owner, so requester 2 is also
    // served by requester 0
    send_request(request(RN_BASE + 8'd2, 12'h503, REQ_READ_SHARED, FORWARD_ADDR));
    wait_count(1, first_snoop + 1, seen);
    if (!seen) begin
      fail("no SnpSharedFwd to the SD owner");
    end else begin
      snoop_id = txsnp_log[first_snoop + 1][84:73];
      $display("gates: SnpSharedFwd to the SD owner on TXSNP in cycle %0d", cycle);
      if (txsnp_log[first_snoop + 1][100:93] !== RN_BASE) fail("SD owner SnpSharedFwd TgtID");
      if (txsnp_log[first_snoop + 1][72:65] !== RN_BASE + 8'd2) fail("SD owner SnpSharedFwd FwdNID");
      if (txsnp_log[first_snoop + 1][64:53] !== 12'h503) fail("SD owner SnpSharedFwd FwdTxnID");
      if (txsnp_log[first_snoop + 1][52:48] !== SNP_SHARED_FWD) fail("SD owner SnpSharedFwd opcode");
    end
    repeat (4) @(negedge clk);
    send_response(response(RN_BASE, snoop_id, RSP_SNP_RESP_FWDED, RESP_SD, RESP_SC));
    repeat (4) @(negedge clk);
    send_response(response(RN_BASE + 8'd2, snoop_id, RSP_COMP_ACK, 3'd0, 3'd0));
    repeat (20) @(negedge clk);
    check_counts(1, 0, 2, 0, "DCT reads");

    // Quiet afterwards
    repeat (100) @(negedge clk);

    if (errors == 0) begin
      $display("gates: PASS, %0d cycles after reset", cycle);
    end else begin
      $display("gates: FAIL, %0d errors", errors);
    end
    $finish;
  end

endmodule

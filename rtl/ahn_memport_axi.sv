// Memory port as an AXI4 manager
//
// Every line is one INCR burst of two 32-byte beats, with ARID the home ID
// modulo 64 and AWID the home ID modulo 32. IDs that share an AXI ID are kept
// in issue order, which is the order their responses return. The read side
// lives in ahn_memport_axi_read, and a read the tracker asked to go direct is
// answered from the buffer by this port. Write data leaves on W in AW order,
// and only B confirms the write.
module ahn_memport_axi
  import ahn_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input node_t i_home_nid,

    // Requests
    input  logic     i_trk_req_valid,
    input  mem_req_t i_trk_req,
    output logic     o_trk_req_ready,
    input  logic     i_binv_req_valid,
    input  mem_req_t i_binv_req,
    output logic     o_binv_req_ready,

    output logic      o_done_valid,
    output mem_done_t o_done,

    input  logic                                         i_retire_valid,
    input  retire_t                                      i_retire,
    input  logic                                         i_found_valid,
    input  hazard_found_t                                i_found,
    input  logic          [NUM_REQ_ID-1:0][NUM_PART-1:0] i_waiter_part,
    input  logic          [NUM_REQ_ID-1:0][NUM_PART-1:0] i_waiter_top,
    output logic          [  NUM_PART-1:0]               o_debt,

    // Requests as they leave, for the partition monitors
    output logic     o_issue_valid,
    output mem_req_t o_issue,

    // AXI4 write address
    output logic                 o_axi_awvalid,
    input  logic                 i_axi_awready,
    output logic [AXI_WID_W-1:0] o_axi_awid,
    output pa_t                  o_axi_awaddr,
    output logic [          7:0] o_axi_awlen,
    output logic [          2:0] o_axi_awsize,
    output logic [          1:0] o_axi_awburst,
    output logic [          3:0] o_axi_awcache,
    output logic [          2:0] o_axi_awprot,
    output qos_t                 o_axi_awqos,

    // AXI4 write response
    input  logic                 i_axi_bvalid,
    output logic                 o_axi_bready,
    input  logic [AXI_WID_W-1:0] i_axi_bid,
    /* verilator lint_off UNUSEDSIGNAL */  // OKAY and EXOKAY are alike for normal accesses
    input  logic [          1:0] i_axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */

    // AXI4 read address
    output logic                 o_axi_arvalid,
    input  logic                 i_axi_arready,
    output logic [AXI_RID_W-1:0] o_axi_arid,
    output pa_t                  o_axi_araddr,
    output logic [          7:0] o_axi_arlen,
    output logic [          2:0] o_axi_arsize,
    output logic [          1:0] o_axi_arburst,
    output logic [          3:0] o_axi_arcache,
    output logic [          2:0] o_axi_arprot,
    output qos_t                 o_axi_arqos,

    // AXI4 read data
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,
    input  logic  [AXI_RID_W-1:0] i_axi_rid,
    input  data_t                 i_axi_rdata,
    input  logic  [          1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,

    // Read beats into the data buffer
    output logic  o_mem_valid,
    output id_t   o_mem_id,
    output logic  o_mem_beat,
    output data_t o_mem_data,
    input  logic  i_mem_ready,

    // Write data and direct replies through the data buffer
    output logic      o_send_valid,
    output dat_send_t o_send,
    input  logic      i_send_ready,

    input  cfg_t       i_cfg,
    output err_event_t o_err
);

  localparam int unsigned WRITE_ALIAS_W = 2;
  localparam int unsigned NUM_WID = 1 << AXI_WID_W;
  localparam logic [3:0] AXI_CACHE = 4'b0011;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [7:0] AXI_LEN_LINE = 8'd1;
  localparam logic [2:0] AXI_SIZE_BEAT = 3'd5;

  typedef logic [WRITE_ALIAS_W-1:0] write_alias_t;

  function automatic logic is_read(input mem_op_e op);
    is_read = (op == MEM_READ_DMT) || (op == MEM_READ_HOME);
  endfunction

  // ------------------------------------------------------------------
  // Scheduling
  // ------------------------------------------------------------------

  logic              push;
  /* verilator lint_off UNUSEDSIGNAL */  // the port keeps only the operation and QoS of a request
  mem_req_t          push_req;
  /* verilator lint_on UNUSEDSIGNAL */
  id_mask_t          pending;
  logic              issue_valid;
  logic              issue_ready;
  logic              issue;
  id_t               issue_id;
  mem_req_t          issue_req;
  part_t             issue_charge_part;
  logic     [   1:0] slots_freed;
  logic     [ID_W:0] slots_used;
  logic              ar_free;
  logic              aw_free;
  id_t               err_line_id;
  line_t             err_line;
  id_t               reply_id;
  /* verilator lint_off UNUSEDSIGNAL */  // a reply needs only the return fields
  mem_req_t          reply_req;
  /* verilator lint_on UNUSEDSIGNAL */

  ahn_mem_sched u_sched (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_cfg              (i_cfg),
      .i_trk_req_valid    (i_trk_req_valid),
      .i_trk_req          (i_trk_req),
      .o_trk_req_ready    (o_trk_req_ready),
      .i_binv_req_valid   (i_binv_req_valid),
      .i_binv_req         (i_binv_req),
      .o_binv_req_ready   (o_binv_req_ready),
      .o_push_valid       (push),
      .o_push             (push_req),
      .i_found_valid      (i_found_valid),
      .i_found            (i_found),
      .i_retire_valid     (i_retire_valid),
      .i_retire           (i_retire),
      .i_waiter_part      (i_waiter_part),
      .i_waiter_top       (i_waiter_top),
      .o_issue_valid      (issue_valid),
      .o_issue_id         (issue_id),
      .o_issue            (issue_req),
      .o_issue_charge_part(issue_charge_part),
      .i_issue_ready      (issue_ready),
      .i_slots_freed      (slots_freed),
      .o_pending          (pending),
      .o_slots_used       (slots_used),
      .i_line_id          (err_line_id),
      .o_line             (err_line),
      .i_request_id       (reply_id),
      .o_request          (reply_req),
      .o_debt             (o_debt)
  );

  assign ar_free = !o_axi_arvalid || i_axi_arready;
  assign aw_free = !o_axi_awvalid || i_axi_awready;
  assign issue_ready = is_read(issue_req.op) ? ar_free : aw_free;
  assign issue = issue_valid && issue_ready;
  assign o_issue_valid = issue;

  // The monitors count a send for the partition it is charged to
  always_comb begin
    o_issue = issue_req;
    o_issue.part_id = issue_charge_part;
  end

  // ------------------------------------------------------------------
  // Address channels
  // ------------------------------------------------------------------

  logic arvalid_r;
  logic awvalid_r;
  logic ar_take;
  logic aw_take;
  id_t  ar_home_r;
  id_t  aw_home_r;

  // The valids are gated by the reset input, because a flop with a
  // synchronous reset would still be high in the first cycle of a reset.
  assign o_axi_arvalid = arvalid_r && i_rst_n;
  assign o_axi_awvalid = awvalid_r && i_rst_n;
  assign ar_take = o_axi_arvalid && i_axi_arready;
  assign aw_take = o_axi_awvalid && i_axi_awready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arvalid_r <= 1'b0;
      awvalid_r <= 1'b0;
    end else begin
      if (issue && is_read(issue_req.op)) begin
        arvalid_r <= 1'b1;
      end else if (i_axi_arready) begin
        arvalid_r <= 1'b0;
      end
      if (issue && !is_read(issue_req.op)) begin
        awvalid_r <= 1'b1;
      end else if (i_axi_awready) begin
        awvalid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue && is_read(issue_req.op)) begin
      ar_home_r <= issue_id;
      o_axi_araddr <= {issue_req.line, LINE_OFFSET_W'(0)};
      o_axi_arqos <= issue_req.qos;
    end
    if (issue && !is_read(issue_req.op)) begin
      aw_home_r <= issue_id;
      o_axi_awaddr <= {issue_req.line, LINE_OFFSET_W'(0)};
      o_axi_awqos <= issue_req.qos;
    end
  end

  assign o_axi_arid = ar_home_r[AXI_RID_W-1:0];
  assign o_axi_arlen = AXI_LEN_LINE;
  assign o_axi_arsize = AXI_SIZE_BEAT;
  assign o_axi_arburst = AXI_BURST_INCR;
  assign o_axi_arcache = AXI_CACHE;
  assign o_axi_arprot = '0;
  assign o_axi_awid = aw_home_r[AXI_WID_W-1:0];
  assign o_axi_awlen = AXI_LEN_LINE;
  assign o_axi_awsize = AXI_SIZE_BEAT;
  assign o_axi_awburst = AXI_BURST_INCR;
  assign o_axi_awcache = AXI_CACHE;
  assign o_axi_awprot = '0;

  // ------------------------------------------------------------------
  // Read side
  // ------------------------------------------------------------------

  logic                     read_done;
  id_t                      read_done_id;
  logic                     read_done_err;
  id_mask_t                 read_wait;
  logic                     read_protocol_err;
  logic     [AXI_RID_W-1:0] read_protocol_rid;

  ahn_memport_axi_read u_read (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_issue       (issue && is_read(issue_req.op)),
      .i_issue_id    (issue_id),
      .i_ar_take     (ar_take),
      .i_ar_home     (ar_home_r),
      .i_axi_rvalid  (i_axi_rvalid),
      .o_axi_rready  (o_axi_rready),
      .i_axi_rid     (i_axi_rid),
      .i_axi_rdata   (i_axi_rdata),
      .i_axi_rresp   (i_axi_rresp),
      .i_axi_rlast   (i_axi_rlast),
      .o_mem_valid   (o_mem_valid),
      .o_mem_id      (o_mem_id),
      .o_mem_beat    (o_mem_beat),
      .o_mem_data    (o_mem_data),
      .i_mem_ready   (i_mem_ready),
      .o_done        (read_done),
      .o_done_id     (read_done_id),
      .o_done_err    (read_done_err),
      .o_waiting     (read_wait),
      .o_protocol_err(read_protocol_err),
      .o_protocol_rid(read_protocol_rid)
  );

  // ------------------------------------------------------------------
  // Write order per AWID
  // ------------------------------------------------------------------

  // Each FIFO holds the upper bits of the home IDs in flight on one AWID, and
  // is as deep as the number of home IDs that share it (three), so it cannot
  // overflow.
  logic                         b_pop;
  logic         [AXI_WID_W-1:0] b_pop_wid;
  write_alias_t [  NUM_WID-1:0] write_head;
  logic         [  NUM_WID-1:0] write_empty;

  for (genvar wid = 0; wid < NUM_WID; wid++) begin : g_write_order
    localparam int unsigned DEPTH = (NUM_ID - 1 - wid) / NUM_WID + 1;

    logic                       order_push;
    logic                       order_pop;
    logic                       full;
    logic [$clog2(DEPTH+1)-1:0] count;

    assign order_push = aw_take && (o_axi_awid == AXI_WID_W'(wid));
    assign order_pop  = b_pop && (b_pop_wid == AXI_WID_W'(wid));

    ahn_fifo #(
        .WIDTH(WRITE_ALIAS_W),
        .DEPTH(DEPTH)
    ) u_order (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (order_push),
        .i_data (aw_home_r[ID_W-1-:WRITE_ALIAS_W]),
        .i_pop  (order_pop),
        .o_data (write_head[wid]),
        .o_empty(write_empty[wid]),
        .o_full (full),
        .o_count(count)
    );

    logic unused_status;
    assign unused_status = ^{full, count};
  end

  // ------------------------------------------------------------------
  // Write responses
  // ------------------------------------------------------------------

  logic                 b_valid_r;
  logic [AXI_WID_W-1:0] b_id_r;
  logic                 b_err_r;
  logic                 b_expected;
  id_t                  b_home;
  logic                 bready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bready_r  <= 1'b0;
      b_valid_r <= 1'b0;
    end else begin
      bready_r  <= 1'b1;
      b_valid_r <= i_axi_bvalid && o_axi_bready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_axi_bvalid && o_axi_bready) begin
      b_id_r  <= i_axi_bid;
      b_err_r <= i_axi_bresp[1];
    end
  end

  assign o_axi_bready = bready_r && i_rst_n;
  assign b_expected = !write_empty[b_id_r];
  assign b_home = {write_head[b_id_r], b_id_r};
  assign b_pop = b_valid_r && b_expected;
  assign b_pop_wid = b_id_r;

  // ------------------------------------------------------------------
  // Per-ID progress
  // ------------------------------------------------------------------

  mem_op_e  [NUM_ID-1:0] op_r;
  qos_t     [NUM_ID-1:0] qos_r;
  id_mask_t              write_wait_r;
  id_mask_t              err_r;
  id_mask_t              done_r;
  id_mask_t              write_wait_nxt;
  id_mask_t              err_nxt;
  id_mask_t              done_nxt;
  id_mask_t              issue_hit;
  logic                  done_pick;
  id_t                   done_pick_id;

  always_comb begin
    for (int id = 0; id < NUM_ID; id++) begin
      issue_hit[id] = issue && (issue_id == id_t'(id));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int id = 0; id < NUM_ID; id++) begin
      if (push && (push_req.id == id_t'(id))) begin
        op_r[id]  <= push_req.op;
        qos_r[id] <= push_req.qos;
      end
    end
  end

  always_comb begin
    write_wait_nxt = write_wait_r;
    err_nxt = err_r;
    done_nxt = done_r;

    if (read_done) begin
      err_nxt[read_done_id]  = read_done_err;
      done_nxt[read_done_id] = 1'b1;
    end

    if (b_pop) begin
      write_wait_nxt[b_home] = 1'b0;
      err_nxt[b_home] = b_err_r;
      done_nxt[b_home] = 1'b1;
    end

    if (done_pick) begin
      done_nxt[done_pick_id] = 1'b0;
    end

    // Issue goes last, for the same reason as in the MESH port
    for (int id = 0; id < NUM_ID; id++) begin
      if (issue_hit[id] && !is_read(issue_req.op)) begin
        write_wait_nxt[id] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_wait_r <= '0;
      err_r <= '0;
      done_r <= '0;
    end else begin
      write_wait_r <= write_wait_nxt;
      err_r <= err_nxt;
      done_r <= done_nxt;
    end
  end

  // A read frees its slot when its last beat enters the buffer, a write
  // when its B arrives.
  assign slots_freed = 2'(read_done) + 2'(b_pop);

  // ------------------------------------------------------------------
  // Done and direct replies
  // ------------------------------------------------------------------

  logic reply_push;
  logic reply_empty;
  logic reply_full;
  logic [$clog2(NUM_ID+1)-1:0] reply_count;
  logic reply_pop;
  logic reply_err_r;

  always_comb begin
    done_pick_id = '0;
    for (int id = NUM_ID - 1; id >= 0; id--) begin
      if (done_r[id]) begin
        done_pick_id = id_t'(id);
      end
    end
  end

  assign done_pick  = (done_r != '0);

  // A read the tracker sent direct expects no done. We answer the requester
  // from the buffer instead, as the subordinate would.
  assign reply_push = done_pick && (op_r[done_pick_id] == MEM_READ_DMT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done_valid <= 1'b0;
    end else begin
      o_done_valid <= done_pick && !reply_push;
    end
  end

  always_ff @(posedge i_clk) begin
    if (done_pick) begin
      o_done.id  <= done_pick_id;
      o_done.op  <= op_r[done_pick_id];
      o_done.err <= err_r[done_pick_id];
    end
  end

  // One entry per read in flight, so the queue cannot overflow.
  ahn_fifo #(
      .WIDTH(ID_W + 1),
      .DEPTH(NUM_ID)
  ) u_reply_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (reply_push),
      .i_data ({done_pick_id, err_r[done_pick_id]}),
      .i_pop  (reply_pop),
      .o_data ({reply_id, reply_err_r}),
      .o_empty(reply_empty),
      .o_full (reply_full),
      .o_count(reply_count)
  );

  // ------------------------------------------------------------------
  // Data buffer sends
  // ------------------------------------------------------------------

  logic                        wsend_empty;
  logic                        wsend_full;
  logic [$clog2(NUM_ID+1)-1:0] wsend_count;
  id_t                         wsend_id;
  logic                        wsend_pop;
  logic                        pick_reply_r;
  logic                        pick_reply;

  // A write's data is queued when its AW is raised. W then keeps AW order,
  // and W never waits for AWREADY, which AXI does not allow.
  logic                        wsend_push;

  assign wsend_push = issue && !is_read(issue_req.op);

  ahn_fifo #(
      .WIDTH(ID_W),
      .DEPTH(NUM_ID)
  ) u_wsend_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (wsend_push),
      .i_data (issue_id),
      .i_pop  (wsend_pop),
      .o_data (wsend_id),
      .o_empty(wsend_empty),
      .o_full (wsend_full),
      .o_count(wsend_count)
  );

  // Replies and write data take turns, and a send waiting for ready keeps
  // its pick so the payload holds.
  logic send_hold_r;
  logic hold_reply_r;

  assign pick_reply = send_hold_r ? hold_reply_r : (!reply_empty && (wsend_empty || pick_reply_r));
  assign o_send_valid = !reply_empty || !wsend_empty;
  assign reply_pop = o_send_valid && i_send_ready && pick_reply;
  assign wsend_pop = o_send_valid && i_send_ready && !pick_reply;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_reply_r <= 1'b0;
      send_hold_r <= 1'b0;
      hold_reply_r <= 1'b0;
    end else begin
      if (o_send_valid && i_send_ready) begin
        pick_reply_r <= !pick_reply;
      end
      send_hold_r <= o_send_valid && !i_send_ready;
      hold_reply_r <= pick_reply;
    end
  end

  always_comb begin
    o_send = '0;
    o_send.qos = qos_r[pick_reply?reply_id : wsend_id];
    o_send.zero_data = 1'b0;
    if (pick_reply) begin
      o_send.id = reply_id;
      o_send.tgt_id = reply_req.return_nid;
      o_send.txn_id = reply_req.return_txn_id;
      o_send.opcode = DAT_COMP_DATA;
      o_send.resp = reply_req.return_resp;
      o_send.resp_err = reply_err_r ? RESPERR_DERR : RESPERR_OK;
      o_send.dbid = txn_t'(reply_id);
      o_send.be_sel = DAT_BE_ALL;
    end else begin
      o_send.id = wsend_id;
      o_send.tgt_id = i_home_nid;
      o_send.txn_id = txn_t'(wsend_id);
      o_send.opcode = DAT_NON_COPY_BACK_WR_DATA;
      o_send.resp = RESP_I;
      o_send.resp_err = RESPERR_OK;
      o_send.be_sel = (op_r[wsend_id] == MEM_WRITE_PTL) ? DAT_BE_NO_MEMORY : DAT_BE_ALL;
    end
  end

  // ------------------------------------------------------------------
  // Errors
  // ------------------------------------------------------------------

  localparam int unsigned ERR_KINDS = 4;

  logic                       b_unexpected;
  logic                       write_err;
  logic                       read_err;
  logic       [ERR_KINDS-1:0] err_valid;
  err_event_t [ERR_KINDS-1:0] err_event;

  assign b_unexpected = b_valid_r && !b_expected;
  assign write_err = b_pop && b_err_r;
  assign read_err = read_done && read_done_err;

  // Events carry the home ID, and the line is looked up as one leaves.
  always_comb begin
    err_valid = {read_err, write_err, b_unexpected, read_protocol_err};
    err_event = '0;
    err_event[0].code = ERR_UNEXPECTED_DAT;
    err_event[0].txn_id = txn_t'(read_protocol_rid);
    err_event[1].code = ERR_UNEXPECTED_RSP;
    err_event[1].txn_id = txn_t'(b_id_r);
    err_event[2].code = ERR_MEM_WRITE;
    err_event[2].txn_id = txn_t'(b_home);
    err_event[3].code = ERR_MEM_READ;
    err_event[3].txn_id = txn_t'(read_done_id);
  end

  ahn_mem_err #(
      .KINDS(ERR_KINDS)
  ) u_err (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (err_valid),
      .i_event  (err_event),
      .o_line_id(err_line_id),
      .i_line   (err_line),
      .o_err    (o_err)
  );

`ifndef SYNTHESIS
  id_mask_t busy;

  assign busy = pending | read_wait | write_wait_r | done_r;

  a_req_id_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !busy[push_req.id]);
  a_issue_id_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue |-> !(read_wait[issue_id] || write_wait_r[issue_id] || done_r[issue_id]));
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      {o_axi_arid, o_axi_araddr, o_axi_arqos}
  ));
  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
      {o_axi_awid, o_axi_awaddr, o_axi_awqos}
  ));
  a_send_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_send_valid && !i_send_ready |=> o_send_valid && $stable(
      o_send
  ));
  a_reply_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reply_push |-> !reply_full);
  a_reply_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(reply_count) <= NUM_ID);
  a_wsend_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wsend_push |-> !wsend_full);
  a_wsend_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wsend_count) <= NUM_ID);
  a_slots_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(slots_used) == $countones(
      read_wait
  ) + $countones(
      write_wait_r
  ));
  a_done_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_pick |-> !read_wait[done_pick_id] && !write_wait_r[done_pick_id]);
`endif

endmodule

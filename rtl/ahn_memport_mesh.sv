// Memory port to the subordinate on the fabric
//
// Requests from the tracker and from back-invalidation leave on TXREQ in the
// order the scheduler gives. A write sends its line through the data buffer
// when the subordinate's DBIDResp arrives and is done once its Comp has come
// and its last beat has left. A home read is done when both CompData beats are
// in, and a DMT read keeps its slot until its ID retires.
module ahn_memport_mesh
  import ahn_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input node_t i_home_nid,
    input node_t i_sn_nid,

    // Requests
    input  logic     i_trk_req_valid,
    input  mem_req_t i_trk_req,
    output logic     o_trk_req_ready,
    input  logic     i_binv_req_valid,
    input  mem_req_t i_binv_req,
    output logic     o_binv_req_ready,

    output logic      o_done_valid,
    output mem_done_t o_done,

    // TXREQ
    output logic      o_txreq_valid,
    output req_flit_t o_txreq,
    input  logic      i_txreq_ready,

    // RXRSP and RXDAT heads, taken every cycle
    input logic      i_rxrsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // subordinate responses carry no state, QoS or credit fields we use
    input rsp_flit_t i_rxrsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      i_rxdat_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // read data goes to the data buffer, we only count beats
    input dat_flit_t i_rxdat,
    /* verilator lint_on UNUSEDSIGNAL */

    // Write data through the data buffer
    output logic      o_send_valid,
    output dat_send_t o_send,
    input  logic      i_send_ready,
    input  logic      i_sent_valid,
    input  dat_sent_t i_sent,

    input logic    i_retire_valid,
    input retire_t i_retire,

    // Heads that back-invalidation waits on
    input logic          i_found_valid,
    input hazard_found_t i_found,
    input  logic [NUM_REQ_ID-1:0][NUM_PART-1:0] i_waiter_part,
    input  logic [NUM_REQ_ID-1:0][NUM_PART-1:0] i_waiter_top,
    output logic [NUM_PART-1:0] o_debt,

    // Requests as they leave, for the partition monitors
    output logic     o_issue_valid,
    output mem_req_t o_issue,

    output id_mask_t   o_expect_mem_data,
    input  cfg_t       i_cfg,
    output err_event_t o_err
);

  localparam int unsigned SEND_W = ID_W + TXN_W;

  typedef struct packed {
    id_t  id;
    txn_t dbid;
  } send_entry_t;

  typedef struct packed {
    logic     valid;
    logic     id_ok;
    id_t      id;
    txn_t     txn_id;
    node_t    src_id;
    logic     from_sn;
    logic     is_comp;
    txn_t     dbid;
    resperr_e resp_err;
  } sn_rsp_t;

  // ------------------------------------------------------------------
  // Scheduling
  // ------------------------------------------------------------------

  logic                  push;
  /* verilator lint_off UNUSEDSIGNAL */  // the port keeps only the operation and QoS of a request
  mem_req_t              push_req;
  /* verilator lint_on UNUSEDSIGNAL */
  id_mask_t              pending;
  logic                  txreq_free;
  logic                  issue_valid;
  logic                  issue;
  id_t                   issue_id;
  id_mask_t              issue_hit;
  mem_req_t              issue_req;
  part_t                 issue_charge_part;
  logic     [       1:0] slots_freed;
  logic     [    ID_W:0] slots_used;
  id_t                   err_line_id;
  line_t                 err_line;
  /* verilator lint_off UNUSEDSIGNAL */  // this port needs only the stored line
  mem_req_t              stored_unused;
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
      .i_issue_ready      (txreq_free),
      .i_slots_freed      (slots_freed),
      .o_pending          (pending),
      .o_slots_used       (slots_used),
      .i_line_id          (err_line_id),
      .o_line             (err_line),
      .i_request_id       ('0),
      .o_request          (stored_unused),
      .o_debt             (o_debt)
  );

  assign txreq_free = !o_txreq_valid || i_txreq_ready;
  assign issue = issue_valid && txreq_free;
  assign o_issue_valid = issue;

  // The monitors count a send for the partition it is charged to
  always_comb begin
    o_issue = issue_req;
    o_issue.part_id = issue_charge_part;
  end

  always_comb begin
    for (int id = 0; id < NUM_ID; id++) begin
      issue_hit[id] = issue && (issue_id == id_t'(id));
    end
  end

  // TXREQ
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_txreq_valid <= 1'b0;
    end else if (issue) begin
      o_txreq_valid <= 1'b1;
    end else if (i_txreq_ready) begin
      o_txreq_valid <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      o_txreq <= '0;
      o_txreq.qos <= issue_req.qos;
      o_txreq.tgt_id <= i_sn_nid;
      o_txreq.src_id <= i_home_nid;
      o_txreq.txn_id <= txn_t'(issue_id);
      o_txreq.size <= size_t'(LINE_OFFSET_W);
      o_txreq.addr <= {issue_req.line, LINE_OFFSET_W'(0)};
      o_txreq.part_id <= issue_req.part_id;
      unique case (issue_req.op)
        MEM_READ_DMT: begin
          o_txreq.opcode <= REQ_READ_NO_SNP;
          o_txreq.return_nid <= issue_req.return_nid;
          o_txreq.return_txn_id <= issue_req.return_txn_id;
          o_txreq.return_resp <= issue_req.return_resp;
        end
        MEM_READ_HOME: begin
          o_txreq.opcode <= REQ_READ_NO_SNP;
          o_txreq.return_nid <= i_home_nid;
          o_txreq.return_txn_id <= txn_t'(issue_id);
          o_txreq.return_resp <= RESP_UC;
        end
        MEM_WRITE_FULL: o_txreq.opcode <= REQ_WRITE_NO_SNP_FULL;
        default: o_txreq.opcode <= REQ_WRITE_NO_SNP_PTL;
      endcase
    end
  end

  // ------------------------------------------------------------------
  // Response capture
  // ------------------------------------------------------------------

  sn_rsp_t rsp_r;
  logic    rsp_take;
  logic    dat_valid_r;
  id_t     dat_id_r;
  logic    dat_beat_r;
  logic    dat_err_r;
  logic    dat_take;

  // Responses on the sink DBID are dropped without a log entry
  assign rsp_take = i_rxrsp_valid && (i_rxrsp.txn_id != SINK_DBID) &&
                    ((i_rxrsp.opcode == RSP_DBID_RESP) || (i_rxrsp.opcode == RSP_COMP));
  // Read data from any other node, or with DataID 2 or 3, is dropped and logged
  // by the data buffer
  assign dat_take = i_rxdat_valid && (i_rxdat.opcode == DAT_COMP_DATA) &&
                    (i_rxdat.src_id == i_sn_nid) && (i_rxdat.txn_id < TXN_W'(NUM_ID)) &&
                    !i_rxdat.data_id[1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r.valid <= 1'b0;
      dat_valid_r <= 1'b0;
    end else begin
      rsp_r.valid <= rsp_take;
      dat_valid_r <= dat_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rsp_take) begin
      rsp_r.id_ok <= (i_rxrsp.txn_id < TXN_W'(NUM_ID));
      rsp_r.id <= i_rxrsp.txn_id[ID_W-1:0];
      rsp_r.txn_id <= i_rxrsp.txn_id;
      rsp_r.src_id <= i_rxrsp.src_id;
      rsp_r.from_sn <= (i_rxrsp.src_id == i_sn_nid);
      rsp_r.is_comp <= (i_rxrsp.opcode == RSP_COMP);
      rsp_r.dbid <= i_rxrsp.dbid;
      rsp_r.resp_err <= i_rxrsp.resp_err;
    end
    if (dat_take) begin
      dat_id_r   <= i_rxdat.txn_id[ID_W-1:0];
      dat_beat_r <= i_rxdat.data_id[0];
      dat_err_r  <= i_rxdat.resp_err[1];
    end
  end

  // ------------------------------------------------------------------
  // Per-ID progress
  // ------------------------------------------------------------------

  mem_op_e  [NUM_ID-1:0] op_r;
  qos_t     [NUM_ID-1:0] qos_r;
  id_mask_t              dmt_slot_r;
  id_mask_t              read_wait_r;
  id_mask_t              read_half_r;
  id_mask_t              read_first_r;
  id_mask_t              write_active_r;
  id_mask_t              write_dbid_r;
  id_mask_t              write_data_r;
  id_mask_t              write_comp_r;
  id_mask_t              err_r;
  id_mask_t              done_r;
  id_mask_t              dmt_slot_nxt;
  id_mask_t              read_wait_nxt;
  id_mask_t              read_half_nxt;
  id_mask_t              read_first_nxt;
  id_mask_t              write_active_nxt;
  id_mask_t              write_dbid_nxt;
  id_mask_t              write_data_nxt;
  id_mask_t              write_comp_nxt;
  id_mask_t              err_nxt;
  id_mask_t              done_nxt;

  logic                  dbid_match;
  logic                  comp_match;
  logic                  read_match;
  logic                  read_last;
  logic                  sent_match;
  logic                  retire_match;
  logic                  done_pick;
  id_t                   done_pick_id;

  assign dbid_match = rsp_r.valid && !rsp_r.is_comp && rsp_r.id_ok && rsp_r.from_sn &&
                      write_dbid_r[rsp_r.id];
  assign comp_match = rsp_r.valid && rsp_r.is_comp && rsp_r.id_ok && rsp_r.from_sn &&
                      write_comp_r[rsp_r.id];
  // A repeat of the beat already in is not counted, because the data buffer
  // drops it and the read must wait for its other beat.
  assign read_match = dat_valid_r && read_wait_r[dat_id_r] &&
                      !(read_half_r[dat_id_r] && (read_first_r[dat_id_r] == dat_beat_r));
  assign read_last = read_match && read_half_r[dat_id_r];
  assign sent_match = i_sent_valid && (i_sent.client == 2'(DB_CLIENT_MEMPORT)) &&
                      write_data_r[i_sent.id];
  assign retire_match = i_retire_valid && dmt_slot_r[i_retire.id];

  always_ff @(posedge i_clk) begin
    for (int id = 0; id < NUM_ID; id++) begin
      if (push && (push_req.id == id_t'(id))) begin
        op_r[id]  <= push_req.op;
        qos_r[id] <= push_req.qos;
      end
    end
  end

  always_comb begin
    dmt_slot_nxt = dmt_slot_r;
    read_wait_nxt = read_wait_r;
    read_half_nxt = read_half_r;
    read_first_nxt = read_first_r;
    write_active_nxt = write_active_r;
    write_dbid_nxt = write_dbid_r;
    write_data_nxt = write_data_r;
    write_comp_nxt = write_comp_r;
    err_nxt = err_r;
    done_nxt = done_r;

    // Subordinate responses
    if (dbid_match) begin
      write_dbid_nxt[rsp_r.id] = 1'b0;
    end
    if (comp_match) begin
      write_comp_nxt[rsp_r.id] = 1'b0;
      err_nxt[rsp_r.id] |= rsp_r.resp_err[1];
    end
    if (sent_match) begin
      write_data_nxt[i_sent.id] = 1'b0;
    end

    // Home read beats
    if (read_match) begin
      err_nxt[dat_id_r] |= dat_err_r;
      if (read_half_r[dat_id_r]) begin
        read_wait_nxt[dat_id_r] = 1'b0;
        read_half_nxt[dat_id_r] = 1'b0;
        done_nxt[dat_id_r] = 1'b1;
      end else begin
        read_half_nxt[dat_id_r]  = 1'b1;
        read_first_nxt[dat_id_r] = dat_beat_r;
      end
    end

    if (retire_match) begin
      dmt_slot_nxt[i_retire.id] = 1'b0;
    end

    // A write is done once its Comp is in and its last beat has left.
    for (int id = 0; id < NUM_ID; id++) begin
      if (write_active_r[id] && !write_dbid_nxt[id] && !write_data_nxt[id] &&
          !write_comp_nxt[id]) begin
        write_active_nxt[id] = 1'b0;
        done_nxt[id] = 1'b1;
      end
    end

    if (done_pick) begin
      done_nxt[done_pick_id] = 1'b0;
    end

    // Issue
    // This step goes last so that the request path from the tracker bypasses
    // the read-modify-write steps above. An issued ID has nothing else in
    // flight, so the order does not change the result.
    for (int id = 0; id < NUM_ID; id++) begin
      if (issue_hit[id]) begin
        err_nxt[id] = 1'b0;
        unique case (issue_req.op)
          MEM_READ_DMT: dmt_slot_nxt[id] = 1'b1;
          MEM_READ_HOME: begin
            read_wait_nxt[id] = 1'b1;
            read_half_nxt[id] = 1'b0;
          end
          default: begin
            write_active_nxt[id] = 1'b1;
            write_dbid_nxt[id]   = 1'b1;
            write_data_nxt[id]   = 1'b1;
            write_comp_nxt[id]   = 1'b1;
          end
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dmt_slot_r <= '0;
      read_wait_r <= '0;
      read_half_r <= '0;
      read_first_r <= '0;
      write_active_r <= '0;
      write_dbid_r <= '0;
      write_data_r <= '0;
      write_comp_r <= '0;
      err_r <= '0;
      done_r <= '0;
    end else begin
      dmt_slot_r <= dmt_slot_nxt;
      read_wait_r <= read_wait_nxt;
      read_half_r <= read_half_nxt;
      read_first_r <= read_first_nxt;
      write_active_r <= write_active_nxt;
      write_dbid_r <= write_dbid_nxt;
      write_data_r <= write_data_nxt;
      write_comp_r <= write_comp_nxt;
      err_r <= err_nxt;
      done_r <= done_nxt;
    end
  end

  assign o_expect_mem_data = read_wait_r;

  // A DMT read frees its slot on retirement, a home read on its second beat
  // and a write on its Comp, so up to three slots free in one cycle.
  assign slots_freed = 2'(retire_match) + 2'(read_last) + 2'(comp_match);

  // ------------------------------------------------------------------
  // Write data
  // ------------------------------------------------------------------

  send_entry_t                        send_in;
  send_entry_t                        send_head;
  logic                               send_empty;
  logic                               send_full;
  logic        [$clog2(NUM_ID+1)-1:0] send_count;

  assign send_in.id   = rsp_r.id;
  assign send_in.dbid = rsp_r.dbid;

  // One entry per write in flight, so the queue cannot overflow.
  ahn_fifo #(
      .WIDTH(SEND_W),
      .DEPTH(NUM_ID)
  ) u_send_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (dbid_match),
      .i_data (send_in),
      .i_pop  (o_send_valid && i_send_ready),
      .o_data (send_head),
      .o_empty(send_empty),
      .o_full (send_full),
      .o_count(send_count)
  );

  assign o_send_valid = !send_empty;

  always_comb begin
    o_send = '0;
    o_send.id = send_head.id;
    o_send.tgt_id = i_sn_nid;
    o_send.txn_id = send_head.dbid;
    o_send.opcode = DAT_NON_COPY_BACK_WR_DATA;
    o_send.resp = RESP_I;
    o_send.resp_err = RESPERR_OK;
    o_send.qos = qos_r[send_head.id];
    o_send.be_sel = (op_r[send_head.id] == MEM_WRITE_PTL) ? DAT_BE_NO_MEMORY : DAT_BE_ALL;
    o_send.zero_data = 1'b0;
  end

  // ------------------------------------------------------------------
  // Done
  // ------------------------------------------------------------------

  always_comb begin
    done_pick_id = '0;
    for (int id = NUM_ID - 1; id >= 0; id--) begin
      if (done_r[id]) begin
        done_pick_id = id_t'(id);
      end
    end
  end

  assign done_pick = (done_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done_valid <= 1'b0;
    end else begin
      o_done_valid <= done_pick;
    end
  end

  always_ff @(posedge i_clk) begin
    if (done_pick) begin
      o_done.id  <= done_pick_id;
      o_done.op  <= op_r[done_pick_id];
      o_done.err <= err_r[done_pick_id];
    end
  end

  // ------------------------------------------------------------------
  // Errors
  // ------------------------------------------------------------------

  localparam int unsigned ERR_KINDS = 3;

  logic                       write_err;
  logic                       read_err;
  logic       [ERR_KINDS-1:0] err_valid;
  err_event_t [ERR_KINDS-1:0] err_event;

  assign write_err = comp_match && rsp_r.resp_err[1];
  assign read_err = read_last && (err_r[dat_id_r] || dat_err_r);

  // Events carry the home ID, and the line is looked up as one leaves.
  always_comb begin
    err_valid = {read_err, write_err, rsp_r.valid && !dbid_match && !comp_match};
    err_event = '0;
    err_event[0].code = ERR_UNEXPECTED_RSP;
    err_event[0].src_id = rsp_r.src_id;
    err_event[0].txn_id = rsp_r.txn_id;
    err_event[1].code = ERR_MEM_WRITE;
    err_event[1].src_id = rsp_r.src_id;
    err_event[1].txn_id = rsp_r.txn_id;
    err_event[2].code = ERR_MEM_READ;
    err_event[2].src_id = i_sn_nid;
    err_event[2].txn_id = txn_t'(dat_id_r);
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

  assign busy = pending | read_wait_r | write_active_r | done_r;

  a_req_id_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !busy[push_req.id]);
  a_issue_id_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue |-> !(dmt_slot_r[issue_id] || read_wait_r[issue_id] || write_active_r[issue_id] ||
                done_r[issue_id]));
  a_txreq_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_txreq_valid && !i_txreq_ready |=> o_txreq_valid && $stable(
      o_txreq
  ));
  a_send_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_send_valid && !i_send_ready |=> o_send_valid && $stable(
      o_send
  ));
  a_send_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dbid_match |-> !send_full);
  a_send_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(send_count) <= NUM_ID);
  a_slots_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(slots_used) == $countones(
      dmt_slot_r
  ) + $countones(
      read_wait_r
  ) + $countones(
      write_comp_r
  ));
  a_done_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_pick |-> !read_wait_r[done_pick_id] && !write_active_r[done_pick_id]);
`endif

endmodule

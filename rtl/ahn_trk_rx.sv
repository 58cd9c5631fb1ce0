// CompAck and write data beats. A write beat is matched at the RXDAT head. A
// CompAck is matched to its entry and source node one cycle earlier, on the
// flit as it enters the RXRSP buffer, so that the retire in the next cycle
// starts at flops. What the entry owes is checked in the head cycle, and
// anything that matches no entry is logged there as a protocol error, as is
// every response or data opcode that no unit takes.
module ahn_trk_rx
  import ahn_pkg::*;
  import ahn_trk_pkg::*;
  import ahn_atomic_pkg::*;
#(
    parameter int unsigned ENTRIES  = TRK_ENTRIES,
    parameter mem_port_e   MEM_PORT = MEM_PORT_MESH
) (
    input logic i_clk,
    input logic i_rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    // Only the header fields that identify a response or a write data beat are
    // read here. The data itself goes to the buffer.
    input logic      i_rxrsp_port_valid,
    input rsp_flit_t i_rxrsp_port,
    input logic      i_rxrsp_valid,
    input rsp_flit_t i_rxrsp,
    input logic      i_rxdat_valid,
    input dat_flit_t i_rxdat,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic       [ENTRIES-1:0]            i_active,
    input trk_req_t   [ENTRIES-1:0]            i_req,
    input trk_flags_t [ENTRIES-1:0]            i_flags,
    input trk_owed_t  [ENTRIES-1:0]            i_owed,
    input logic       [ENTRIES-1:0][BEATS-1:0] i_beats,

    output logic   [ENTRIES-1:0] o_ack,
    output logic   [ENTRIES-1:0] o_ack_match,
    output id_t                  o_ack_id,
    output part_t                o_ack_part,
    output class_t               o_ack_class,
    output logic   [ENTRIES-1:0] o_beat,
    output logic                 o_beat_index,
    output logic                 o_beat_dirty,
    output logic                 o_beat_full,
    output logic                 o_beat_err,

    output id_mask_t     o_expect_req_data,
    output req_id_mask_t o_expect_operand,

    output err_event_t o_err
);

  logic port_is_ack;
  logic [ENTRIES-1:0] port_match;
  part_t port_part;
  class_t port_class;
  logic [ENTRIES-1:0] ack_match_r;
  id_t ack_id_r;
  part_t ack_part_r;
  class_t ack_class_r;
  logic rsp_is_ack;
  logic rsp_not_ours;
  logic rsp_unclaimed;
  logic rsp_unexpected;
  logic dat_is_write;
  logic dat_cancel;
  logic dat_copyback;
  logic dat_non_copyback;
  logic dat_sink;
  logic dat_in_range;
  logic [ENTRIES-1:0] beat_ready;
  logic dat_unexpected;

  err_event_t rsp_err_event;
  err_event_t dat_err_event;
  err_event_t held_err_r;
  err_event_t err_r;

  // Match on entry, whole TxnID and source node. The node fields of an entry
  // change only at allocation, and an entry allocated in this cycle still
  // owes its lookup in the next, so checking them a cycle early is exact.
  assign port_is_ack = i_rxrsp_port_valid && (i_rxrsp_port.opcode == RSP_COMP_ACK);

  always_comb begin
    port_part  = '0;
    port_class = '0;
    for (int n = 0; n < ENTRIES; n++) begin
      port_match[n] = port_is_ack && (i_rxrsp_port.txn_id == txn_t'(n)) &&
          ((i_flags[n].stash_ack ? i_req[n].stash_nid : i_req[n].src_id) ==
           i_rxrsp_port.src_id);
      if (port_match[n]) begin
        port_part  = port_part | i_req[n].part_id;
        port_class = port_class | qos_class(i_req[n].qos);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_match_r <= '0;
      ack_id_r    <= '0;
      ack_part_r  <= '0;
      ack_class_r <= '0;
    end else begin
      ack_match_r <= port_match;
      ack_id_r    <= i_rxrsp_port.txn_id[ID_W-1:0];
      ack_part_r  <= port_part;
      ack_class_r <= port_class;
    end
  end

  // CompAck. A back-invalidation never expects one, so a CompAck on its ID is
  // logged here like any other stray. The sink DBID of error responses is
  // dropped without a log entry.
  assign rsp_is_ack = i_rxrsp_valid && (i_rxrsp.opcode == RSP_COMP_ACK);

  // What the entry owes, at the head
  always_comb begin
    for (int n = 0; n < ENTRIES; n++) begin
      o_ack[n] = ack_match_r[n] && i_active[n] && i_owed[n].ack && !i_owed[n].lookup;
    end
  end

  assign o_ack_match = ack_match_r;
  assign o_ack_id = ack_id_r;
  assign o_ack_part = ack_part_r;
  assign o_ack_class = ack_class_r;

  // Responses that no other unit takes. The snoop engine takes snoop
  // responses, and in MESH the memory port takes the subordinate's Comp and
  // DBIDResp. Everything else is ours to log.
  function automatic logic unclaimed_opcode(input rsp_op_e opcode);
    unique case (opcode)
      RSP_COMP_ACK, RSP_SNP_RESP, RSP_SNP_RESP_FWDED: unclaimed_opcode = 1'b0;
      RSP_COMP, RSP_DBID_RESP: unclaimed_opcode = (MEM_PORT == MEM_PORT_AXI);
      default: unclaimed_opcode = 1'b1;
    endcase
  endfunction

  assign rsp_not_ours = (i_rxrsp.txn_id == SINK_DBID);
  assign rsp_unclaimed = i_rxrsp_valid && unclaimed_opcode(i_rxrsp.opcode);
  assign rsp_unexpected = ((rsp_is_ack && (o_ack == '0)) || rsp_unclaimed) && !rsp_not_ours;

  // Write data beats. We log every stray beat, on a back-invalidation ID too,
  // because the data buffer leaves write data to us and no other unit expects it.
  // WriteDataCancel is never taken, so it is logged wherever it lands.
  assign dat_is_write = i_rxdat_valid && ((i_rxdat.opcode == DAT_COPY_BACK_WR_DATA) ||
                                          (i_rxdat.opcode == DAT_NON_COPY_BACK_WR_DATA));
  assign dat_cancel = i_rxdat_valid && (i_rxdat.opcode == DAT_WRITE_DATA_CANCEL);
  assign dat_sink = (i_rxdat.txn_id == SINK_DBID);
  assign dat_in_range = (i_rxdat.data_id < dataid_t'(BEATS));
  assign dat_copyback = (i_rxdat.opcode == DAT_COPY_BACK_WR_DATA);
  assign dat_non_copyback = (i_rxdat.opcode == DAT_NON_COPY_BACK_WR_DATA);
  assign o_beat_index = i_rxdat.data_id[0];
  assign o_beat_dirty = i_rxdat.resp[2];
  assign o_beat_full = (i_rxdat.be == '1);
  assign o_beat_err = (i_rxdat.resp_err == RESPERR_DERR) || (i_rxdat.resp_err == RESPERR_NDERR);

  always_comb begin
    for (int n = 0; n < ENTRIES; n++) begin
      beat_ready[n] = i_owed[n].wdata && !i_beats[n][o_beat_index] &&
          (i_flags[n].copyback ? dat_copyback : dat_non_copyback) &&
          (i_req[n].src_id == i_rxdat.src_id);
      o_beat[n] = dat_is_write && dat_in_range && (i_rxdat.txn_id == txn_t'(n)) && beat_ready[n];
    end
  end

  assign dat_unexpected = ((dat_is_write && (o_beat == '0)) || dat_cancel) && !dat_sink;

  // Write data expected per ID. The operand of an atomic goes to the operand
  // store instead of the buffer line, and only a beat that passes our source
  // and repeat checks is stored.
  always_comb begin
    o_expect_req_data = '0;
    o_expect_operand  = '0;
    for (int n = 0; n < ENTRIES; n++) begin
      o_expect_req_data[n] = i_owed[n].wdata && !i_flags[n].atomic;
      o_expect_operand[n]  = beat_ready[n] && i_flags[n].atomic && dat_in_range;
    end
  end

  // Protocol errors. A data error in the same cycle as a response error is
  // held for one cycle so that both reach the log.
  always_comb begin
    rsp_err_event = '0;
    rsp_err_event.valid = rsp_unexpected;
    rsp_err_event.code = ERR_UNEXPECTED_RSP;
    rsp_err_event.src_id = i_rxrsp.src_id;
    rsp_err_event.txn_id = i_rxrsp.txn_id;
    dat_err_event = '0;
    dat_err_event.valid = dat_unexpected;
    dat_err_event.code = ERR_UNEXPECTED_DAT;
    dat_err_event.src_id = i_rxdat.src_id;
    dat_err_event.txn_id = i_rxdat.txn_id;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= '0;
      held_err_r <= '0;
    end else if (held_err_r.valid) begin
      err_r <= held_err_r;
      held_err_r <= rsp_err_event.valid ? rsp_err_event : dat_err_event;
    end else if (rsp_err_event.valid) begin
      err_r <= rsp_err_event;
      held_err_r <= dat_err_event;
    end else begin
      err_r <= dat_err_event;
    end
  end

  assign o_err = err_r;

`ifndef SYNTHESIS
  // The RXRSP buffer is popped every cycle, so its head is the flit that was
  // at its input one cycle before. These checks fail if that ever changes.
  logic [ENTRIES-1:0] head_ack;

  always_comb begin
    for (int n = 0; n < ENTRIES; n++) begin
      head_ack[n] = rsp_is_ack && (i_rxrsp.txn_id == txn_t'(n)) && i_active[n] &&
          i_owed[n].ack && !i_owed[n].lookup &&
          ((i_flags[n].stash_ack ? i_req[n].stash_nid : i_req[n].src_id) == i_rxrsp.src_id);
    end
  end

  a_ack_head_agrees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ack == head_ack);
  a_ack_match_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (ack_match_r != '0) |-> (rsp_is_ack && (i_rxrsp.txn_id == txn_t'(ack_id_r)) &&
                              (ack_match_r == (ENTRIES'(1) << ack_id_r))));
  a_ack_match_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(ack_match_r));
  a_ack_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_ack));
  a_beat_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_beat));
`endif

endmodule

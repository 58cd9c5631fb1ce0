// Answer match of the collector. We decide in the cycle a response or data
// beat reaches its RX head whether it is a target's answer, so the verdict
// is registered with the capture and the data buffer gets it from a flop.
// The state read here lags by the answers still in the capture registers,
// which we take into account.
module ahn_snoop_match
  import ahn_pkg::*;
  import ahn_snoop_pkg::*;
(
    input id_mask_t              i_active,
    input rn_mask_t [NUM_ID-1:0] i_pending,
    input rn_mask_t [NUM_ID-1:0] i_owing,
    input rn_mask_t [NUM_ID-1:0] i_owed_beat,

    // Snoops not yet sent
    input id_mask_t i_queued,
    input logic     i_issue_valid,
    input id_t      i_issue_id,
    input rn_mask_t i_issue_unsent,

    // Heads
    input logic i_rsp_valid,
    input logic i_rsp_id_ok,
    input id_t  i_rsp_id,
    input logic i_rsp_rn_ok,
    input rn_t  i_rsp_rn,
    input logic i_dat_valid,
    input logic i_dat_id_ok,
    input id_t  i_dat_id,
    input logic i_dat_rn_ok,
    input rn_t  i_dat_rn,
    input logic i_dat_beat,
    input logic i_dat_beat_ok,

    // Capture registers
    /* verilator lint_off UNUSEDSIGNAL */  // only the match fields are read here
    input snoop_rsp_t i_last_rsp,
    input snoop_rsp_t i_last_dat,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic o_rsp_first,
    output logic o_dat_first,
    output logic o_dat_second
);

  // An answer counts only once the snoop to its source has left. A job in
  // the queue has sent nothing, and the job being sent has sent all but its
  // unsent targets.
  logic rsp_sent;
  logic dat_sent;

  assign rsp_sent = !i_queued[i_rsp_id] &&
                    !(i_issue_valid && (i_issue_id == i_rsp_id) && i_issue_unsent[i_rsp_rn]);
  assign dat_sent = !i_queued[i_dat_id] &&
                    !(i_issue_valid && (i_issue_id == i_dat_id) && i_issue_unsent[i_dat_rn]);

  // Answers of the same target still in the capture registers
  logic rsp_last_rsp;
  logic rsp_last_first;
  logic dat_last_rsp;
  logic dat_last_first;
  logic dat_last_second;

  assign rsp_last_rsp = i_last_rsp.valid && i_last_rsp.first && (i_last_rsp.id == i_rsp_id) &&
                        (i_last_rsp.rn == i_rsp_rn);
  assign rsp_last_first = i_last_dat.valid && i_last_dat.first && (i_last_dat.id == i_rsp_id) &&
                          (i_last_dat.rn == i_rsp_rn);
  assign dat_last_rsp = i_last_rsp.valid && i_last_rsp.first && (i_last_rsp.id == i_dat_id) &&
                        (i_last_rsp.rn == i_dat_rn);
  assign dat_last_first = i_last_dat.valid && i_last_dat.first && (i_last_dat.id == i_dat_id) &&
                          (i_last_dat.rn == i_dat_rn);
  assign dat_last_second = i_last_dat.valid && i_last_dat.second && (i_last_dat.id == i_dat_id) &&
                           (i_last_dat.rn == i_dat_rn);

  // Response
  assign o_rsp_first = i_rsp_valid && i_rsp_id_ok && i_rsp_rn_ok && i_active[i_rsp_id] && rsp_sent &&
                       i_pending[i_rsp_id][i_rsp_rn] && !rsp_last_rsp && !rsp_last_first;

  // Data beat. A beat from the target whose response matches in the same
  // cycle is that target's second answer. The second beat must carry the
  // DataID the first one left owed.
  logic dat_ok;
  logic dat_pending;
  logic dat_owing;
  logic dat_owed_beat;
  logic dat_after_rsp;

  assign dat_ok = i_dat_valid && i_dat_id_ok && i_dat_rn_ok && i_dat_beat_ok && i_active[i_dat_id] &&
                  dat_sent;
  assign dat_pending = i_pending[i_dat_id][i_dat_rn] && !dat_last_rsp && !dat_last_first;
  assign dat_after_rsp = o_rsp_first && (i_rsp_id == i_dat_id) && (i_rsp_rn == i_dat_rn);

  always_comb begin
    if (dat_last_first) begin
      dat_owing = 1'b1;
      dat_owed_beat = !i_last_dat.beat;
    end else begin
      dat_owing = i_owing[i_dat_id][i_dat_rn] && !dat_last_second;
      dat_owed_beat = i_owed_beat[i_dat_id][i_dat_rn];
    end
  end

  assign o_dat_first  = dat_ok && dat_pending && !dat_after_rsp;
  assign o_dat_second = dat_ok && dat_owing && (i_dat_beat == dat_owed_beat);

endmodule

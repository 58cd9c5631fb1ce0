// Read side of the collector. The response and the data beat in the capture
// registers carry their match verdicts, and we fold each one that counts into
// the summary of its ID. The collector writes the results back to the one ID
// each names.
module ahn_snoop_fold
  import ahn_pkg::*;
  import ahn_snoop_pkg::*;
(
    input  snp_done_t  [NUM_ID-1:0] i_summary,
    input  id_mask_t                i_has_data,
    input  id_mask_t                i_stash,
    input  rn_t        [NUM_ID-1:0] i_stash_rn,
    /* verilator lint_off UNUSEDSIGNAL */  // error and buffer fields are for the collector
    input  snoop_rsp_t              i_rsp,
    input  snoop_rsp_t              i_dat,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    o_rsp_match,
    output logic                    o_dat_first,
    output logic                    o_dat_second,
    output snp_done_t               o_rsp_summary,
    output snp_done_t               o_dat_summary
);

  localparam logic [1:0] STATE_I = 2'b00;
  localparam logic [1:0] STATE_SD = 2'b11;

  logic rsp_pull;
  snoop_rsp_t rsp_folded;
  snp_done_t dat_base;

  assign o_rsp_match = i_rsp.valid && i_rsp.first;
  assign o_dat_first = i_dat.valid && i_dat.first;
  assign o_dat_second = i_dat.valid && i_dat.second;

  // DataPull counts only in the stash target's answer to its stash snoop
  assign rsp_pull = i_rsp.data_pull && i_stash[i_rsp.id] && (i_stash_rn[i_rsp.id] == i_rsp.rn);

  always_comb begin
    rsp_folded = i_rsp;
    rsp_folded.data_pull = rsp_pull;
  end

  // Fold one response into a summary. The state a target keeps is the low two
  // bits of Resp, and bit 2 says it passed dirty data.
  /* verilator lint_off UNUSEDSIGNAL */  // the matching fields of a response are used before the fold
  function automatic snp_done_t fold(input snp_done_t summary, input snoop_rsp_t rsp,
                                     input logic first);
    fold = summary;
    if (first) begin
      if (rsp.resp[1:0] != STATE_I) begin
        fold.holders[rsp.rn] = 1'b1;
      end
      if (rsp.resp[1:0] == STATE_SD) begin
        fold.dirty_owner_valid = 1'b1;
        fold.dirty_owner = rsp.rn;
      end
      if (rsp.fwded) begin
        fold.fwded = 1'b1;
        fold.fwd_state = rsp.fwd_state;
      end
      fold.data_pull |= rsp.data_pull;
    end
    fold.err |= rsp.resp_err[1];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Folded summaries
  // We fold each response once, on the summary its ID selects, rather than
  // build a fold per ID. Both can hit one ID in a cycle, and the data beat
  // then folds over the response's result.
  always_comb begin
    o_rsp_summary = fold(i_summary[i_rsp.id], rsp_folded, 1'b1);
    dat_base = (o_rsp_match && (i_rsp.id == i_dat.id)) ? o_rsp_summary : i_summary[i_dat.id];
    o_dat_summary = fold(dat_base, i_dat, o_dat_first);
    if (i_has_data[i_dat.id]) begin
      o_dat_summary.data_valid = 1'b1;
      o_dat_summary.data_dirty |= i_dat.resp[2];
    end
  end

endmodule

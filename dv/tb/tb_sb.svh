// Home port checker: field legality, then the reference model's expectation
class tb_sb;
  longint grants[NUM_CLASS];
  longint retry_acks;
  longint retries[NUM_CLASS];
  longint dmt_reads;

  // Back-invalidation snoops per line
  longint binv_snoops[line_t];

  // Cycle of the latest requester write data and snoop data beats
  longint wdata_cycle = -1;
  longint snp_data_cycle = -1;

  // Cycle of the latest RXREQ flit
  longint rxreq_last = -1;

  // Home latency of filter-missing reads, RXREQ flit to DMT ReadNoSnp flit
  longint rxreq_cycle[int];
  longint dmt_latency_min = -1;
  longint dmt_latency_sum;
  longint dmt_latency_last = -1;
  longint dmt_latency_max = -1;

  // Latest flits of a few kinds, for directed tests that run one request at a time
  req_flit_t txreq_last;
  rsp_flit_t comp_last;
  longint snoops;

  // Cycles of the latest CompAck on RXRSP and PCrdGrant on TXRSP, and of the
  // latest CompAck on each TxnID
  longint ack_cycle = -1;
  txn_t ack_txn;
  longint ack_cycle_of[int];
  longint grant_cycle = -1;

  // The model serves the request classes this release builds, as the package lists them
  function new();
    for (int op = 0; op < 128; op++) cm_set_built(op, int'(req_supported(req_op_e'(op))));
  endfunction

  function string req_str(req_flit_t f);
    return $sformatf("%s tgt 0x%02h src 0x%02h txn 0x%03h addr 0x%0h size %0d ret 0x%02h/0x%03h/%s",
                     f.opcode.name(), f.tgt_id, f.src_id, f.txn_id, f.addr, f.size, f.return_nid,
                     f.return_txn_id, f.return_resp.name());
  endfunction

  function string rsp_str(rsp_flit_t f);
    return $sformatf("%s tgt 0x%02h src 0x%02h txn 0x%03h dbid 0x%03h resp %s fwd %s err %s",
                     f.opcode.name(), f.tgt_id, f.src_id, f.txn_id, f.dbid, f.resp.name(), f.fwd_state.name(),
                     f.resp_err.name());
  endfunction

  function string snp_str(snp_flit_t f);
    return $sformatf("%s tgt 0x%02h txn 0x%03h line 0x%0h fwd 0x%02h/0x%03h",
                     f.opcode.name(), f.tgt_id, f.txn_id, f.addr, f.fwd_nid, f.fwd_txn_id);
  endfunction

  function string dat_str(dat_flit_t f);
    return $sformatf("%s tgt 0x%02h src 0x%02h txn 0x%03h dbid 0x%03h beat %0d resp %s err %s be %h",
                     f.opcode.name(), f.tgt_id, f.src_id, f.txn_id, f.dbid, f.data_id, f.resp.name(),
                     f.resp_err.name(), f.be);
  endfunction

  // The home copies the request's QoS into every flit of its transaction
  function void check_qos(string s, int id, qos_t qos);
    int e = cm_txn_qos(id);
    if (e >= 0) `TB_CHECK({s, $sformatf(" on ID %0d: QoS", id)}, e, qos)
  endfunction

  function void tx_req(req_flit_t f);
    int e_nid, e_txn, e_resp;
    if (tb_ctx::trace) $display("%0d TXREQ %s", tb_ctx::cycle, req_str(f));
    txreq_last = f;
    `TB_CHECK({"TXREQ ", req_str(f), ": SrcID"}, HOME_NID, f.src_id)
    `TB_ASSERT({"TXREQ ", req_str(f), ": opcode is ReadNoSnp, WriteNoSnpFull or WriteNoSnpPtl"},
               f.opcode inside {REQ_READ_NO_SNP, REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL})
    tb_ctx::model(cm_txreq(int'(f.tgt_id), int'(f.txn_id), int'(f.opcode), longint'(f.addr),
                           int'(f.return_nid), int'(f.return_txn_id), int'(f.return_resp),
                           e_nid, e_txn, e_resp));
    `TB_CHECK({"TXREQ ", req_str(f), ": Size"}, 6, f.size)
    `TB_CHECK({"TXREQ ", req_str(f), ": address is line aligned"}, 0, f.addr[LINE_OFFSET_W-1:0])
    `TB_CHECK({"TXREQ ", req_str(f), ": AllowRetry"}, 0, f.allow_retry)
    `TB_CHECK({"TXREQ ", req_str(f), ": ExpCompAck"}, 0, f.exp_comp_ack)
    check_qos("TXREQ", int'(f.txn_id), f.qos);
    if (cm_txn_part(int'(f.txn_id)) >= 0) `TB_CHECK({"TXREQ ", req_str(f), ": PartID"}, cm_txn_part(int'(f.txn_id)), f.part_id)
    if (f.opcode == REQ_READ_NO_SNP) begin
      `TB_CHECK({"TXREQ ", req_str(f), ": ReturnNID"}, e_nid, f.return_nid)
      `TB_CHECK({"TXREQ ", req_str(f), ": ReturnTxnID"}, e_txn, f.return_txn_id)
      if (f.return_nid != HOME_NID) begin
        int key = {f.return_nid, f.return_txn_id};
        `TB_CHECK({"TXREQ ", req_str(f), ": ReturnResp"}, e_resp, f.return_resp)
        dmt_reads++;
        if (rxreq_cycle.exists(key)) begin
          longint latency = tb_ctx::cycle - rxreq_cycle[key] - 1;
          if (dmt_latency_min < 0 || latency < dmt_latency_min) dmt_latency_min = latency;
          dmt_latency_sum += latency;
          dmt_latency_last = latency;
          if (latency > dmt_latency_max) dmt_latency_max = latency;
          rxreq_cycle.delete(key);
        end
      end
    end
  endfunction

  function void tx_rsp(rsp_flit_t f);
    int e_op, e_err, e_resp, e_dbid, e_pcrd, e_part;
    if (tb_ctx::trace) $display("%0d TXRSP %s", tb_ctx::cycle, rsp_str(f));
    `TB_CHECK({"TXRSP ", rsp_str(f), ": SrcID"}, HOME_NID, f.src_id)
    `TB_ASSERT({"TXRSP ", rsp_str(f), ": opcode is one the home sends"},
               f.opcode inside {RSP_COMP, RSP_COMP_DBID_RESP, RSP_DBID_RESP, RSP_RETRY_ACK,
               RSP_PCRD_GRANT})
    tb_ctx::model(cm_txrsp(int'(f.tgt_id), int'(f.txn_id), int'(f.opcode), int'(f.resp_err),
                           int'(f.resp), int'(f.dbid), int'(f.pcrd_type), int'(f.part_id), e_op, e_err,
                           e_resp, e_dbid, e_pcrd, e_part));
    `TB_CHECK({"TXRSP ", rsp_str(f), ": opcode"}, e_op, f.opcode)
    case (f.opcode)
      RSP_RETRY_ACK: begin
        `TB_CHECK({"TXRSP ", rsp_str(f), ": PCrdType"}, e_pcrd, f.pcrd_type)
        `TB_CHECK({"TXRSP ", rsp_str(f), ": PartID"}, e_part, f.part_id)
        retry_acks++;
        retries[f.pcrd_type]++;
      end
      RSP_PCRD_GRANT: begin
        `TB_CHECK({"TXRSP ", rsp_str(f), ": TxnID"}, 0, f.txn_id)
        `TB_CHECK({"TXRSP ", rsp_str(f), ": QoS class"}, f.pcrd_type, qos_class(f.qos))
        grants[f.pcrd_type]++;
        grant_cycle = tb_ctx::cycle - 1;
      end
      default: begin
        if (f.opcode == RSP_COMP) comp_last = f;
        if (f.dbid != SINK_DBID) check_qos("TXRSP", int'(f.dbid), f.qos);
        `TB_CHECK({"TXRSP ", rsp_str(f), ": RespErr"}, e_err, f.resp_err)
        `TB_CHECK({"TXRSP ", rsp_str(f), ": Resp"}, e_resp, f.resp)
        `TB_CHECK({"TXRSP ", rsp_str(f), ": DBID"}, e_dbid, f.dbid)
      end
    endcase
  endfunction

  function void tx_snp(snp_flit_t f);
    int e_op, e_nid, e_txn;
    if (tb_ctx::trace) $display("%0d TXSNP %s", tb_ctx::cycle, snp_str(f));
    snoops++;
    `TB_CHECK({"TXSNP ", snp_str(f), ": SrcID"}, HOME_NID, f.src_id)
    `TB_ASSERT({"TXSNP ", snp_str(f), ": target is a requester"}, is_rn(f.tgt_id))
    `TB_CHECK({"TXSNP ", snp_str(f), ": slice of the line"}, SLICE_ID, line_slice(f.addr))
    tb_ctx::model(cm_txsnp(int'(f.tgt_id), int'(f.txn_id), int'(f.opcode), longint'(f.addr),
                           int'(f.fwd_nid), int'(f.fwd_txn_id), e_op, e_nid, e_txn));
    `TB_CHECK({"TXSNP ", snp_str(f), ": opcode"}, e_op, f.opcode)
    check_qos("TXSNP", int'(f.txn_id), f.qos);
    if (f.txn_id >= BINV_ID_BASE) begin
      if (!binv_snoops.exists(f.addr)) binv_snoops[f.addr] = 0;
      binv_snoops[f.addr]++;
    end
    `TB_CHECK({"TXSNP ", snp_str(f), ": DoNotGoToSD"}, 0, f.do_not_go_to_sd)
    tb_ctx::model(cm_txsnp_ret_to_src(int'(f.txn_id), int'(f.opcode), int'(f.ret_to_src)));
    if (f.opcode inside {SNP_SHARED_FWD, SNP_CLEAN_FWD, SNP_ONCE_FWD, SNP_NOT_SHARED_DIRTY_FWD,
                         SNP_UNIQUE_FWD}) begin
      `TB_CHECK({"TXSNP ", snp_str(f), ": FwdNID"}, e_nid, f.fwd_nid)
      `TB_CHECK({"TXSNP ", snp_str(f), ": FwdTxnID"}, e_txn, f.fwd_txn_id)
    end
  endfunction

  function void tx_dat(dat_flit_t f);
    int e_op, e_err, e_resp, e_dbid, e_home;
    bit [31:0] e_be;
    bit [255:0] e_data;
    if (tb_ctx::trace) $display("%0d TXDAT %s", tb_ctx::cycle, dat_str(f));
    `TB_CHECK({"TXDAT ", dat_str(f), ": SrcID"}, HOME_NID, f.src_id)
    `TB_ASSERT({"TXDAT ", dat_str(f), ": DataID is a beat number"}, f.data_id <= 1)
    tb_ctx::model(cm_txdat(int'(f.tgt_id), int'(f.txn_id), int'(f.opcode), int'(f.resp_err),
                           int'(f.resp), int'(f.dbid), int'(f.data_id), int'(f.home_nid), f.be, f.data,
                           e_op, e_err, e_resp, e_dbid, e_home, e_be, e_data));
    `TB_CHECK({"TXDAT ", dat_str(f), ": opcode"}, e_op, f.opcode)
    `TB_CHECK({"TXDAT ", dat_str(f), ": byte enables"}, e_be, f.be)
    if (f.opcode == DAT_COMP_DATA) begin
      `TB_CHECK({"TXDAT ", dat_str(f), ": RespErr"}, e_err, f.resp_err)
      `TB_CHECK({"TXDAT ", dat_str(f), ": Resp"}, e_resp, f.resp)
      `TB_CHECK({"TXDAT ", dat_str(f), ": HomeNID"}, e_home, f.home_nid)
      `TB_CHECK_DATA({"TXDAT ", dat_str(f), ": data"}, e_data, f.data)
      if (f.dbid != SINK_DBID) check_qos("TXDAT", int'(f.dbid), f.qos);
    end else begin
      for (int b = 0; b < 32; b++)
        if (f.be[b]) `TB_CHECK({"TXDAT ", dat_str(f), $sformatf(": data byte %0d", b)}, e_data[b*8+:8], f.data[b*8+:8])
    end
  endfunction

  function void rx_req(req_flit_t f);
    if (tb_ctx::trace) $display("%0d RXREQ %s", tb_ctx::cycle, req_str(f));
    rxreq_last = tb_ctx::cycle;
    if (req_kind(f.opcode) == KIND_READ) rxreq_cycle[{f.src_id, f.txn_id}] = tb_ctx::cycle;
    tb_ctx::model(cm_rxreq(int'(f.src_id), int'(f.txn_id), int'(f.opcode), int'(f.size), longint'(f.addr),
                           int'(f.qos), int'(f.part_id), int'(f.allow_retry), int'(f.pcrd_type),
                           int'(f.excl)));
    cm_rxreq_stash(int'(f.src_id), int'(f.txn_id), int'(f.stash_nid_valid), int'(f.stash_nid));
  endfunction

  function void rx_rsp(rsp_flit_t f);
    if (tb_ctx::trace) $display("%0d RXRSP %s", tb_ctx::cycle, rsp_str(f));
    if (f.opcode == RSP_COMP_ACK) begin
      ack_cycle = tb_ctx::cycle;
      ack_txn = f.txn_id;
      ack_cycle_of[int'(f.txn_id)] = tb_ctx::cycle;
    end
    cm_rxrsp_pull(int'(f.data_pull));
    tb_ctx::model(cm_rxrsp(int'(f.src_id), int'(f.txn_id), int'(f.opcode), int'(f.resp_err), int'(f.resp),
                           int'(f.fwd_state), int'(f.dbid)));
  endfunction

  function void rx_dat(dat_flit_t f);
    if (tb_ctx::trace) $display("%0d RXDAT %s", tb_ctx::cycle, dat_str(f));
    if (f.opcode == DAT_NON_COPY_BACK_WR_DATA) wdata_cycle = tb_ctx::cycle;
    if (f.opcode inside {DAT_SNP_RESP_DATA, DAT_SNP_RESP_DATA_PTL}) snp_data_cycle = tb_ctx::cycle;
    tb_ctx::model(cm_rxdat(int'(f.src_id), int'(f.txn_id), int'(f.opcode), int'(f.resp_err), int'(f.resp),
                           int'(f.fwd_state), int'(f.dbid), int'(f.data_id), f.be, f.data));
  endfunction
endclass

// Cover points of the test plan, seen at the ports and in the testbench models

module tb_cover
  import ahn_pkg::*;
  import tb_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input dut_in_t din,
  input dut_out_t dout,
  input axi_in_t ain,
  input axi_out_t aout,
  input logic apb_psel,
  input logic apb_penable,
  input logic apb_pwrite,
  input logic [APB_ADDR_W-1:0] apb_paddr,
  input logic [31:0] apb_prdata
);

`define TB_OP_STATE(op, state) ((int'(op)) * 4 + (int'(state)))
`define TB_ATOMIC_SIZES(name, op) \
    bins name``_1 = {(int'(op)) * 8 + 0}; \
    bins name``_2 = {(int'(op)) * 8 + 1}; \
    bins name``_4 = {(int'(op)) * 8 + 2}; \
    bins name``_8 = {(int'(op)) * 8 + 3};

  // Request opcode by the filter state it leaves, as the reference model retires it
  covergroup cg_request with function sample (int op_state);
    option.per_instance = 1;
    request: coverpoint op_state {
      bins read_no_snp_i = {`TB_OP_STATE(REQ_READ_NO_SNP, SF_I)};
      bins read_once_i = {`TB_OP_STATE(REQ_READ_ONCE, SF_I)};
      bins read_once_s = {`TB_OP_STATE(REQ_READ_ONCE, SF_S)};
      bins read_once_o = {`TB_OP_STATE(REQ_READ_ONCE, SF_O)};
      bins read_once_u = {`TB_OP_STATE(REQ_READ_ONCE, SF_U)};
      bins read_clean_s = {`TB_OP_STATE(REQ_READ_CLEAN, SF_S)};
      bins read_clean_o = {`TB_OP_STATE(REQ_READ_CLEAN, SF_O)};
      bins read_clean_u = {`TB_OP_STATE(REQ_READ_CLEAN, SF_U)};
      bins read_not_shared_dirty_s = {`TB_OP_STATE(REQ_READ_NOT_SHARED_DIRTY, SF_S)};
      bins read_not_shared_dirty_o = {`TB_OP_STATE(REQ_READ_NOT_SHARED_DIRTY, SF_O)};
      bins read_not_shared_dirty_u = {`TB_OP_STATE(REQ_READ_NOT_SHARED_DIRTY, SF_U)};
      bins read_shared_s = {`TB_OP_STATE(REQ_READ_SHARED, SF_S)};
      bins read_shared_o = {`TB_OP_STATE(REQ_READ_SHARED, SF_O)};
      bins read_shared_u = {`TB_OP_STATE(REQ_READ_SHARED, SF_U)};
      bins read_unique_u = {`TB_OP_STATE(REQ_READ_UNIQUE, SF_U)};
      bins clean_unique_u = {`TB_OP_STATE(REQ_CLEAN_UNIQUE, SF_U)};
      bins make_unique_u = {`TB_OP_STATE(REQ_MAKE_UNIQUE, SF_U)};
      bins evict_i = {`TB_OP_STATE(REQ_EVICT, SF_I)};
      bins evict_s = {`TB_OP_STATE(REQ_EVICT, SF_S)};
      bins evict_o = {`TB_OP_STATE(REQ_EVICT, SF_O)};
      bins evict_u = {`TB_OP_STATE(REQ_EVICT, SF_U)};
      bins clean_shared_i = {`TB_OP_STATE(REQ_CLEAN_SHARED, SF_I)};
      bins clean_shared_s = {`TB_OP_STATE(REQ_CLEAN_SHARED, SF_S)};
      bins clean_shared_o = {`TB_OP_STATE(REQ_CLEAN_SHARED, SF_O)};
      bins clean_shared_u = {`TB_OP_STATE(REQ_CLEAN_SHARED, SF_U)};
      bins clean_invalid_i = {`TB_OP_STATE(REQ_CLEAN_INVALID, SF_I)};
      bins make_invalid_i = {`TB_OP_STATE(REQ_MAKE_INVALID, SF_I)};
      bins write_back_full_i = {`TB_OP_STATE(REQ_WRITE_BACK_FULL, SF_I)};
      bins write_back_full_s = {`TB_OP_STATE(REQ_WRITE_BACK_FULL, SF_S)};
      bins write_back_full_o = {`TB_OP_STATE(REQ_WRITE_BACK_FULL, SF_O)};
      bins write_back_full_u = {`TB_OP_STATE(REQ_WRITE_BACK_FULL, SF_U)};
      bins write_back_ptl_i = {`TB_OP_STATE(REQ_WRITE_BACK_PTL, SF_I)};
      bins write_back_ptl_s = {`TB_OP_STATE(REQ_WRITE_BACK_PTL, SF_S)};
      bins write_back_ptl_o = {`TB_OP_STATE(REQ_WRITE_BACK_PTL, SF_O)};
      bins write_back_ptl_u = {`TB_OP_STATE(REQ_WRITE_BACK_PTL, SF_U)};
      bins write_clean_full_s = {`TB_OP_STATE(REQ_WRITE_CLEAN_FULL, SF_S)};
      bins write_clean_full_o = {`TB_OP_STATE(REQ_WRITE_CLEAN_FULL, SF_O)};
      bins write_clean_full_u = {`TB_OP_STATE(REQ_WRITE_CLEAN_FULL, SF_U)};
      bins write_no_snp_full_i = {`TB_OP_STATE(REQ_WRITE_NO_SNP_FULL, SF_I)};
      bins write_no_snp_ptl_i = {`TB_OP_STATE(REQ_WRITE_NO_SNP_PTL, SF_I)};
      bins write_unique_full_i = {`TB_OP_STATE(REQ_WRITE_UNIQUE_FULL, SF_I)};
      bins write_unique_ptl_i = {`TB_OP_STATE(REQ_WRITE_UNIQUE_PTL, SF_I)};
      bins write_unique_full_stash_i = {`TB_OP_STATE(REQ_WRITE_UNIQUE_FULL_STASH, SF_I)};
      bins write_unique_full_stash_u = {`TB_OP_STATE(REQ_WRITE_UNIQUE_FULL_STASH, SF_U)};
      bins stash_once_shared_i = {`TB_OP_STATE(REQ_STASH_ONCE_SHARED, SF_I)};
      bins stash_once_shared_s = {`TB_OP_STATE(REQ_STASH_ONCE_SHARED, SF_S)};
      bins stash_once_shared_o = {`TB_OP_STATE(REQ_STASH_ONCE_SHARED, SF_O)};
      bins stash_once_shared_u = {`TB_OP_STATE(REQ_STASH_ONCE_SHARED, SF_U)};
      bins stash_once_unique_i = {`TB_OP_STATE(REQ_STASH_ONCE_UNIQUE, SF_I)};
      bins stash_once_unique_s = {`TB_OP_STATE(REQ_STASH_ONCE_UNIQUE, SF_S)};
      bins stash_once_unique_o = {`TB_OP_STATE(REQ_STASH_ONCE_UNIQUE, SF_O)};
      bins stash_once_unique_u = {`TB_OP_STATE(REQ_STASH_ONCE_UNIQUE, SF_U)};
      bins atomic_store_i = {`TB_OP_STATE(REQ_ATOMIC_STORE_ADD, SF_I),
                               `TB_OP_STATE(REQ_ATOMIC_STORE_CLR, SF_I),
                               `TB_OP_STATE(REQ_ATOMIC_STORE_EOR, SF_I),
                               `TB_OP_STATE(REQ_ATOMIC_STORE_SET, SF_I),
                               `TB_OP_STATE(REQ_ATOMIC_STORE_SMAX, SF_I),
                               `TB_OP_STATE(REQ_ATOMIC_STORE_SMIN, SF_I),
                               `TB_OP_STATE(REQ_ATOMIC_STORE_UMAX, SF_I),
                               `TB_OP_STATE(REQ_ATOMIC_STORE_UMIN, SF_I)};
      bins atomic_load_i = {`TB_OP_STATE(REQ_ATOMIC_LOAD_ADD, SF_I),
                              `TB_OP_STATE(REQ_ATOMIC_LOAD_CLR, SF_I),
                              `TB_OP_STATE(REQ_ATOMIC_LOAD_EOR, SF_I),
                              `TB_OP_STATE(REQ_ATOMIC_LOAD_SET, SF_I),
                              `TB_OP_STATE(REQ_ATOMIC_LOAD_SMAX, SF_I),
                              `TB_OP_STATE(REQ_ATOMIC_LOAD_SMIN, SF_I),
                              `TB_OP_STATE(REQ_ATOMIC_LOAD_UMAX, SF_I),
                              `TB_OP_STATE(REQ_ATOMIC_LOAD_UMIN, SF_I)};
      bins atomic_swap_i = {`TB_OP_STATE(REQ_ATOMIC_SWAP, SF_I)};
      bins atomic_compare_i = {`TB_OP_STATE(REQ_ATOMIC_COMPARE, SF_I)};
    }
  endgroup

  // Atomic operation by operand size in bytes; AtomicCompare carries compare and swap halves
  covergroup cg_atomic with function sample (int op_size);
    option.per_instance = 1;
    atomic: coverpoint op_size {
      `TB_ATOMIC_SIZES(store_add, REQ_ATOMIC_STORE_ADD)
      `TB_ATOMIC_SIZES(store_clr, REQ_ATOMIC_STORE_CLR)
      `TB_ATOMIC_SIZES(store_eor, REQ_ATOMIC_STORE_EOR)
      `TB_ATOMIC_SIZES(store_set, REQ_ATOMIC_STORE_SET)
      `TB_ATOMIC_SIZES(store_smax, REQ_ATOMIC_STORE_SMAX)
      `TB_ATOMIC_SIZES(store_smin, REQ_ATOMIC_STORE_SMIN)
      `TB_ATOMIC_SIZES(store_umax, REQ_ATOMIC_STORE_UMAX)
      `TB_ATOMIC_SIZES(store_umin, REQ_ATOMIC_STORE_UMIN)
      `TB_ATOMIC_SIZES(load_add, REQ_ATOMIC_LOAD_ADD)
      `TB_ATOMIC_SIZES(load_clr, REQ_ATOMIC_LOAD_CLR)
      `TB_ATOMIC_SIZES(load_eor, REQ_ATOMIC_LOAD_EOR)
      `TB_ATOMIC_SIZES(load_set, REQ_ATOMIC_LOAD_SET)
      `TB_ATOMIC_SIZES(load_smax, REQ_ATOMIC_LOAD_SMAX)
      `TB_ATOMIC_SIZES(load_smin, REQ_ATOMIC_LOAD_SMIN)
      `TB_ATOMIC_SIZES(load_umax, REQ_ATOMIC_LOAD_UMAX)
      `TB_ATOMIC_SIZES(load_umin, REQ_ATOMIC_LOAD_UMIN)
      `TB_ATOMIC_SIZES(swap, REQ_ATOMIC_SWAP)
      bins compare_2 = {int'(REQ_ATOMIC_COMPARE) * 8 + 1};
      bins compare_4 = {int'(REQ_ATOMIC_COMPARE) * 8 + 2};
      bins compare_8 = {int'(REQ_ATOMIC_COMPARE) * 8 + 3};
      bins compare_16 = {int'(REQ_ATOMIC_COMPARE) * 8 + 4};
      bins compare_32 = {int'(REQ_ATOMIC_COMPARE) * 8 + 5};
    }
  endgroup

  // Stash outcome at the home: target not valid, target already recorded, declined, pulled
  covergroup cg_stash with function sample (int op_outcome);
    option.per_instance = 1;
    stash: coverpoint op_outcome {
      bins stash_once_shared_bad_target = {int'(REQ_STASH_ONCE_SHARED) * 4 + 0};
      bins stash_once_shared_recorded = {int'(REQ_STASH_ONCE_SHARED) * 4 + 1};
      bins stash_once_shared_declined = {int'(REQ_STASH_ONCE_SHARED) * 4 + 2};
      bins stash_once_shared_pulled = {int'(REQ_STASH_ONCE_SHARED) * 4 + 3};
      bins stash_once_unique_bad_target = {int'(REQ_STASH_ONCE_UNIQUE) * 4 + 0};
      bins stash_once_unique_recorded = {int'(REQ_STASH_ONCE_UNIQUE) * 4 + 1};
      bins stash_once_unique_declined = {int'(REQ_STASH_ONCE_UNIQUE) * 4 + 2};
      bins stash_once_unique_pulled = {int'(REQ_STASH_ONCE_UNIQUE) * 4 + 3};
      bins write_unique_full_stash_bad_target = {int'(REQ_WRITE_UNIQUE_FULL_STASH) * 4 + 0};
      bins write_unique_full_stash_declined = {int'(REQ_WRITE_UNIQUE_FULL_STASH) * 4 + 2};
      bins write_unique_full_stash_pulled = {int'(REQ_WRITE_UNIQUE_FULL_STASH) * 4 + 3};
    }
  endgroup

  // Stash snoop by the target's cache state and its DataPull. A StashOnce target is never
  // recorded, so by inclusion it holds no copy.
  covergroup cg_stash_target with function sample (int snoop_state_pull);
    option.per_instance = 1;
    target: coverpoint snoop_state_pull {
      bins stash_shared_i_declined = {int'(SNP_STASH_SHARED) * 16 + ST_I * 2};
      bins stash_shared_i_pulled = {int'(SNP_STASH_SHARED) * 16 + ST_I * 2 + 1};
      bins stash_unique_i_declined = {int'(SNP_STASH_UNIQUE) * 16 + ST_I * 2};
      bins stash_unique_i_pulled = {int'(SNP_STASH_UNIQUE) * 16 + ST_I * 2 + 1};
      bins make_invalid_stash_i_declined = {int'(SNP_MAKE_INVALID_STASH) * 16 + ST_I * 2};
      bins make_invalid_stash_i_pulled = {int'(SNP_MAKE_INVALID_STASH) * 16 + ST_I * 2 + 1};
      bins make_invalid_stash_uc_declined = {int'(SNP_MAKE_INVALID_STASH) * 16 + ST_UC * 2};
      bins make_invalid_stash_uc_pulled = {int'(SNP_MAKE_INVALID_STASH) * 16 + ST_UC * 2 + 1};
      bins make_invalid_stash_ud_declined = {int'(SNP_MAKE_INVALID_STASH) * 16 + ST_UD * 2};
      bins make_invalid_stash_ud_pulled = {int'(SNP_MAKE_INVALID_STASH) * 16 + ST_UD * 2 + 1};
      bins make_invalid_stash_sc_declined = {int'(SNP_MAKE_INVALID_STASH) * 16 + ST_SC * 2};
      bins make_invalid_stash_sc_pulled = {int'(SNP_MAKE_INVALID_STASH) * 16 + ST_SC * 2 + 1};
      bins make_invalid_stash_sd_declined = {int'(SNP_MAKE_INVALID_STASH) * 16 + ST_SD * 2};
      bins make_invalid_stash_sd_pulled = {int'(SNP_MAKE_INVALID_STASH) * 16 + ST_SD * 2 + 1};
      bins make_invalid_stash_udp_declined = {int'(SNP_MAKE_INVALID_STASH) * 16 + ST_UDP * 2};
      bins make_invalid_stash_udp_pulled = {int'(SNP_MAKE_INVALID_STASH) * 16 + ST_UDP * 2 + 1};
      bins make_invalid_stash_uce_declined = {int'(SNP_MAKE_INVALID_STASH) * 16 + ST_UCE * 2};
      bins make_invalid_stash_uce_pulled = {int'(SNP_MAKE_INVALID_STASH) * 16 + ST_UCE * 2 + 1};
    }
  endgroup

  // Retry and credit by class
  localparam int CREDIT_RETRY_ACK = 0;
  localparam int CREDIT_GRANT = 1;
  localparam int CREDIT_SPENT = 2;
  localparam int CREDIT_RETURN = 3;

  covergroup cg_credit with function sample (int kind_class);
    option.per_instance = 1;
    credit: coverpoint kind_class {
      bins retry_ack[] = {[CREDIT_RETRY_ACK * 4:CREDIT_RETRY_ACK * 4 + 3]};
      bins pcrd_grant[] = {[CREDIT_GRANT * 4:CREDIT_GRANT * 4 + 3]};
      bins credited_request[] = {[CREDIT_SPENT * 4:CREDIT_SPENT * 4 + 3]};
      bins pcrd_return[] = {[CREDIT_RETURN * 4:CREDIT_RETURN * 4 + 3]};
    }
  endgroup

  // Error log codes read over APB
  covergroup cg_error with function sample (int code);
    option.per_instance = 1;
    error: coverpoint code {
      bins bad_opcode = {1};
      bins bad_size = {2};
      bins bad_slice = {3};
      bins bad_source = {4};
      bins mem_read = {5};
      bins mem_write = {6};
      bins snoop = {7};
      bins unexpected_rsp = {8};
      bins unexpected_dat = {9};
      bins no_credit = {10};
      bins retry_overflow = {11};
      bins sf_uncorrectable = {12};
      bins sf_poison_full = {13};
    }
  endgroup

  // Rows of the Where requests meet table that the testbench can see
  covergroup cg_meet with function sample (int row);
    option.per_instance = 1;
    meet: coverpoint row {
      bins same_line = {MEET_SAME_LINE};
      bins same_set = {MEET_SAME_SET};
      bins back_invalidation_before_lookup = {MEET_BINV_BEFORE_LOOKUP};
      bins earlier_request_other_partition = {MEET_OTHER_PARTITION};
      bins followup_and_own_maintenance = {MEET_FOLLOWUP_OWN};
      bins followup_and_later_request = {MEET_FOLLOWUP_LATER};
      bins forwarder_response_before_comp_ack = {MEET_FWD_BEFORE_ACK};
      bins comp_ack_before_forwarder_response = {MEET_ACK_BEFORE_FWD};
      bins write_and_snoop_data = {MEET_WRITE_AND_SNOOP_DATA};
      bins snoop_and_memory_data = {MEET_SNOOP_AND_MEMORY_DATA};
      bins arrival_behind_waiting_retries = {MEET_ARRIVAL_RETRIED};
      bins ninth_retry = {MEET_RETRY_OVERFLOW};
      bins stash_declined_all_classes_retrying = {MEET_STASH_DECLINE_ALL_CLASSES};
      bins two_exclusives = {MEET_TWO_EXCLUSIVES};
      bins exclusive_and_write = {MEET_EXCL_AND_WRITE};
      bins poison_clear_and_lookup = {MEET_POISON_CLEAR_LOOKUP};
      bins copyback_and_invalidating_snoop = {MEET_CROSS_INVALIDATING};
      bins copyback_and_forwarding_snoop = {MEET_CROSS_FORWARDING};
      bins copyback_and_back_invalidation = {MEET_BINV_COPYBACK};
      bins atomic_and_holder_request = {MEET_ATOMIC_OWNER_TOGETHER};
      bins axi_read_id_reused = {MEET_AXI_READ_SAME_ID};
      bins axi_write_id_reused = {MEET_AXI_WRITE_SAME_ID};
      bins requester_data_and_axi_r = {MEET_RXDAT_AXI_R};
      bins quota_write_under_arrivals = {MEET_QUOTA_WRITE_ARRIVAL};
      bins two_errors = {MEET_TWO_ERRORS};
    }
  endgroup

  // Requests waiting on the line of a back-invalidation when it retires
  covergroup cg_back_invalidation with function sample (int waiting);
    option.per_instance = 1;
    chain: coverpoint waiting {
      bins one_waiting = {1};
      bins several_waiting = {[2:$]};
    }
  endgroup

  cg_request request_cover = new();
  cg_atomic atomic_cover = new();
  cg_stash stash_cover = new();
  cg_stash_target stash_target_cover = new();
  cg_credit credit_cover = new();
  cg_error error_cover = new();
  cg_meet meet_cover = new();
  cg_back_invalidation back_invalidation_cover = new();

  function automatic void take(int kind, int a, int b, int c);
    case (kind)
      COV_RETIRE: begin
        request_cover.sample(a * 4 + (c & 3));
        if (a >= int'(REQ_ATOMIC_STORE_ADD)) atomic_cover.sample(a * 8 + b);
        if (a >= int'(REQ_WRITE_UNIQUE_FULL_STASH) && a <= int'(REQ_STASH_ONCE_SHARED))
          stash_cover.sample(a * 4 + ((c >> 4) & 3));
      end
      COV_BINV: back_invalidation_cover.sample(a);
      COV_MEET: meet_cover.sample(a);
      COV_STASH_SNOOP: stash_target_cover.sample(a * 16 + b * 2 + c);
      default: tb_ctx::fail($sformatf("unknown cover event kind %0d", kind));
    endcase
  endfunction

  // AXI IDs with a burst outstanding
  int read_open[1 << AXI_RID_W];
  int write_open[1 << AXI_WID_W];
  longint last_arrival = -100;

  always @(posedge clk) begin
    int kind, a, b, c;
    tb_cov::event_t noted;
    while (cm_cover_pop(kind, a, b, c) != 0) take(kind, a, b, c);
    while (tb_cov::events.size() != 0) begin
      noted = tb_cov::events.pop_front();
      take(noted.kind, noted.a, noted.b, noted.c);
    end

    if (!rst_n) begin
      read_open = '{default: 0};
      write_open = '{default: 0};
    end else begin
      // Credits at the ports
      if (din.rxreq_valid && din.rxreq.opcode == REQ_PCRD_RETURN)
        credit_cover.sample(CREDIT_RETURN * 4 + int'(din.rxreq.pcrd_type));
      else if (din.rxreq_valid && !din.rxreq.allow_retry)
        credit_cover.sample(CREDIT_SPENT * 4 + int'(qos_class(din.rxreq.qos)));
      if (dout.txrsp_valid && dout.txrsp.opcode == RSP_RETRY_ACK)
        credit_cover.sample(CREDIT_RETRY_ACK * 4 + int'(dout.txrsp.pcrd_type));
      if (dout.txrsp_valid && dout.txrsp.opcode == RSP_PCRD_GRANT)
        credit_cover.sample(CREDIT_GRANT * 4 + int'(dout.txrsp.pcrd_type));
      if (din.rxreq_valid) last_arrival = tb_ctx::cycle;

      // Error log and quota writes over APB
      if (apb_psel && apb_penable && dout.apb_pready) begin
        if (!apb_pwrite && apb_paddr == REG_ERR_LOG_INFO && apb_prdata[31]) begin
          error_cover.sample(int'(apb_prdata[3:0]));
          if (apb_prdata[30]) meet_cover.sample(MEET_TWO_ERRORS);
        end
        if (apb_pwrite && apb_paddr < REG_CLASS_WEIGHT && tb_ctx::cycle - last_arrival <= 4)
          meet_cover.sample(MEET_QUOTA_WRITE_ARRIVAL);
      end

      // AXI IDs
      if (din.rxdat_valid && ain.rvalid) meet_cover.sample(MEET_RXDAT_AXI_R);
      if (aout.arvalid && ain.arready) begin
        if (read_open[aout.arid] != 0) meet_cover.sample(MEET_AXI_READ_SAME_ID);
        read_open[aout.arid]++;
      end
      if (ain.rvalid && aout.rready && ain.rlast && read_open[ain.rid] != 0) read_open[ain.rid]--;
      if (aout.awvalid && ain.awready) begin
        if (write_open[aout.awid] != 0) meet_cover.sample(MEET_AXI_WRITE_SAME_ID);
        write_open[aout.awid]++;
      end
      if (ain.bvalid && aout.bready && write_open[ain.bid] != 0) write_open[ain.bid]--;
    end
  end

`undef TB_OP_STATE
`undef TB_ATOMIC_SIZES

endmodule

// Data buffer write side
//
// Every RXDAT beat is checked against its line's expect bits, requester,
// kind of write data, subordinate and beats already seen, and an accepted
// beat, or else an AXI read beat, is merged into its line by source rank. A
// snoop beat is merged only if the snoop engine counts it, which it tells us
// one cycle later. A beat that does not rewrite its whole word reads the old
// word in the cycle after it arrives and writes the merged word one cycle
// later. The line masks are kept in ahn_databuf_masks, and beats that no
// other unit logs are logged here as unexpected.
module ahn_databuf_merge
  import ahn_pkg::*;
#(
    parameter mem_port_e MEM_PORT = MEM_PORT_MESH
) (
    input logic  i_clk,
    input logic  i_rst_n,
    input node_t i_sn_nid,

    // Line clears
    input logic   i_alloc_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // only the ID, requester and opcode of an allocation are kept
    input alloc_t i_alloc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic   i_binv_clear_valid,
    input id_t    i_binv_clear_id,

    // RXDAT head, taken every cycle
    input logic      i_rxdat_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // response and routing fields belong to the flow owners
    input dat_flit_t i_rxdat,
    /* verilator lint_on UNUSEDSIGNAL */
    input id_mask_t  i_expect_req_data,
    input id_mask_t  i_expect_snp_data,
    input id_mask_t  i_expect_mem_data,
    input logic      i_snp_beat_counted,

    // Memory read beats, AXI build
    input  logic  i_mem_valid,
    input  id_t   i_mem_id,
    input  logic  i_mem_beat,
    input  data_t i_mem_data,
    output logic  o_mem_ready,

    // Stage 1 and its old-word read
    output logic  o_stage_valid,
    output id_t   o_stage_id,
    output logic  o_stage_beat,
    output logic  o_read_valid,
    input  data_t i_read_data  [BEATS],

    // Stage 2 bank write
    output logic  o_write_valid,
    output id_t   o_write_id,
    output logic  o_write_beat,
    output data_t o_write_data,
    output data_t o_forward_data,

    output line_mask_t [NUM_ID-1:0] o_req_mask,
    output line_mask_t [NUM_ID-1:0] o_snp_mask,
    output line_mask_t [NUM_ID-1:0] o_mem_mask,

    output err_event_t o_err
);

  typedef enum logic [1:0] {
    RANK_NONE = 2'd0,
    RANK_REQ  = 2'd1,
    RANK_SNP  = 2'd2,
    RANK_MEM  = 2'd3
  } rank_e;

  function automatic rank_e rank_of(input dat_op_e opcode);
    unique case (opcode)
      DAT_COPY_BACK_WR_DATA, DAT_NON_COPY_BACK_WR_DATA: rank_of = RANK_REQ;
      DAT_SNP_RESP_DATA, DAT_SNP_RESP_DATA_PTL, DAT_SNP_RESP_DATA_FWDED: rank_of = RANK_SNP;
      DAT_COMP_DATA: rank_of = RANK_MEM;
      default: rank_of = RANK_NONE;
    endcase
  endfunction

  // Line state
  line_mask_t [NUM_ID-1:0]            req_mask;
  line_mask_t [NUM_ID-1:0]            snp_mask;
  line_mask_t [NUM_ID-1:0]            mem_mask;
  node_t      [NUM_ID-1:0]            requester;
  logic       [NUM_ID-1:0]            copyback;
  logic       [NUM_ID-1:0][BEATS-1:0] req_seen;
  logic       [NUM_ID-1:0][BEATS-1:0] mem_seen;

  // Write stage 1
  logic                               w1_valid_r;
  logic                               w1_need_old_r;
  id_t                                w1_id_r;
  logic                               w1_beat_r;
  rank_e                              w1_rank_r;
  be_t                                w1_be_r;
  data_t                              w1_data_r;

  // ------------------------------------------------------------------
  // RXDAT head
  // ------------------------------------------------------------------

  rank_e                              head_rank;
  id_t                                head_id;
  logic                               head_in_range;
  logic                               head_sink;
  logic                               head_expected;
  logic                               head_beat_ok;
  logic                               head_owned;
  logic                               head_accept;
  logic                               head_unexpected;
  logic                               head_beat;

  assign head_rank = rank_of(i_rxdat.opcode);
  assign head_id = i_rxdat.txn_id[ID_W-1:0];
  assign head_in_range = (i_rxdat.txn_id < TXN_W'(NUM_ID));
  assign head_sink = (i_rxdat.txn_id == SINK_DBID);
  assign head_beat = i_rxdat.data_id[0];

  // A beat is merged only if it is beat 0 or 1, write data comes from the
  // line's requester with the opcode its request sends, memory data from the
  // subordinate, and neither write data nor memory data repeats a beat. The
  // tracker counts a write beat under the same rules, so both keep one view
  // of the beats taken. Snoop data may come from several holders, so the
  // snoop engine checks its source and repeats, and its verdict stops a
  // stray in write stage 1.
  // A line allocated in this cycle counts as already clear.
  logic  head_fresh;
  logic  head_clear;
  node_t head_requester;
  logic  alloc_copyback;

  assign head_fresh = i_alloc_valid && (i_alloc.id == head_id);
  assign head_clear = head_fresh || (i_binv_clear_valid && (i_binv_clear_id == head_id));
  assign head_requester = head_fresh ? i_alloc.src_id : requester[head_id];
  assign alloc_copyback = (req_kind(i_alloc.opcode) == KIND_COPYBACK);

  // The kind of write data is checked on every line before the pick by
  // TxnID, which already fans out to the other per-line lookups, to keep it
  // off the TxnID path into o_mem_ready.
  logic [NUM_ID-1:0] line_copyback;
  logic [NUM_ID-1:0] req_kind_ok;

  always_comb begin
    line_copyback = copyback;
    if (i_alloc_valid) begin
      line_copyback[i_alloc.id] = alloc_copyback;
    end
  end

  assign req_kind_ok = i_expect_req_data &
                       ~(line_copyback ^ {NUM_ID{i_rxdat.opcode == DAT_COPY_BACK_WR_DATA}});

  always_comb begin
    head_beat_ok = (i_rxdat.data_id[1] == 1'b0);
    unique case (head_rank)
      RANK_REQ:
      head_beat_ok &= (i_rxdat.src_id == head_requester) &&
          (head_clear || !req_seen[head_id][head_beat]);
      RANK_MEM:
      head_beat_ok &= (i_rxdat.src_id == i_sn_nid) && (head_clear || !mem_seen[head_id][head_beat]);
      default: ;
    endcase
  end

  always_comb begin
    unique case (head_rank)
      RANK_REQ: head_expected = head_in_range && req_kind_ok[head_id];
      RANK_SNP: head_expected = head_in_range && i_expect_snp_data[head_id];
      RANK_MEM: head_expected = head_in_range && i_expect_mem_data[head_id];
      default:  head_expected = 1'b0;
    endcase
    head_expected &= head_beat_ok;
  end

  // The tracker logs stray write data and every WriteDataCancel, and the snoop
  // engine stray snoop data, because they also see the source of each beat.
  // We log only the beats that no other unit takes, so one bad beat makes one
  // log entry.
  assign head_owned = (head_rank == RANK_REQ) || (head_rank == RANK_SNP) ||
                      (i_rxdat.opcode == DAT_WRITE_DATA_CANCEL);
  assign head_accept = i_rxdat_valid && head_expected;
  assign head_unexpected = i_rxdat_valid && !head_expected && !head_sink && !head_owned;

  // ------------------------------------------------------------------
  // Write input: the RXDAT head, or else an AXI read beat
  // ------------------------------------------------------------------

  // RXDAT cannot wait, so a read beat goes in only when RXDAT brings nothing.
  logic  mem_take;
  logic  in_valid;
  id_t   in_id;
  logic  in_beat;
  rank_e in_rank;
  be_t   in_be;
  data_t in_data;
  be_t   in_req_bytes;
  be_t   in_snp_bytes;
  logic  in_after_w1;
  logic  in_whole;
  logic  in_need_old;

  assign o_mem_ready = !head_accept;
  assign mem_take = i_mem_valid && !head_accept;
  assign in_valid = head_accept || mem_take;
  assign in_id = head_accept ? head_id : i_mem_id;
  assign in_beat = head_accept ? head_beat : i_mem_beat;
  assign in_rank = head_accept ? head_rank : RANK_MEM;
  assign in_be = head_accept ? i_rxdat.be : '1;
  assign in_data = head_accept ? i_rxdat.data : i_mem_data;

  // Old word needed unless the beat rewrites all of it. The masks do not yet
  // hold a beat of the same word in write stage 1, so such a beat counts as
  // data already there.
  assign in_req_bytes = req_mask[in_id][in_beat*BE_W+:BE_W];
  assign in_snp_bytes = snp_mask[in_id][in_beat*BE_W+:BE_W];
  assign in_after_w1 = w1_valid_r && (w1_id_r == in_id) && (w1_beat_r == in_beat);

  always_comb begin
    unique case (in_rank)
      RANK_REQ: in_whole = 1'b1;
      RANK_SNP: in_whole = (in_req_bytes == '0) && !in_after_w1;
      RANK_MEM: in_whole = ((in_req_bytes | in_snp_bytes) == '0) && !in_after_w1;
      default:  in_whole = 1'b0;
    endcase
  end

  assign in_need_old = (in_be != '0) && !(in_whole && (in_be == '1));

  // Unexpected data log
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_err <= '0;
    end else begin
      o_err.valid  <= head_unexpected;
      o_err.code   <= ERR_UNEXPECTED_DAT;
      o_err.src_id <= i_rxdat.src_id;
      o_err.addr   <= '0;
      o_err.txn_id <= i_rxdat.txn_id;
    end
  end

  // ------------------------------------------------------------------
  // Write path, stage 1: masks and old-word read
  // ------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w1_valid_r <= 1'b0;
      w1_need_old_r <= 1'b0;
    end else begin
      w1_valid_r <= in_valid;
      w1_need_old_r <= in_valid && in_need_old;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_valid) begin
      w1_id_r   <= in_id;
      w1_beat_r <= in_beat;
      w1_rank_r <= in_rank;
      w1_be_r   <= in_be;
      w1_data_r <= in_data;
    end
  end

  be_t  w1_req_bytes;
  be_t  w1_snp_bytes;
  be_t  w1_write_bytes;
  logic w1_keep;

  assign w1_req_bytes = req_mask[w1_id_r][w1_beat_r*BE_W+:BE_W];
  assign w1_snp_bytes = snp_mask[w1_id_r][w1_beat_r*BE_W+:BE_W];

  // A snoop beat that does not count writes no byte and sets no mask bit
  assign w1_keep = w1_valid_r && ((w1_rank_r != RANK_SNP) || i_snp_beat_counted);

  // Merge rank
  always_comb begin
    unique case (w1_rank_r)
      RANK_REQ: w1_write_bytes = w1_be_r;
      RANK_SNP: w1_write_bytes = w1_be_r & ~w1_req_bytes;
      RANK_MEM: w1_write_bytes = w1_be_r & ~w1_req_bytes & ~w1_snp_bytes;
      default:  w1_write_bytes = '0;
    endcase
  end

  // ------------------------------------------------------------------
  // Write path, stage 2: merge and write
  // ------------------------------------------------------------------

  logic  w2_valid_r;
  id_t   w2_id_r;
  logic  w2_beat_r;
  be_t   w2_bytes_r;
  data_t w2_data_r;
  logic  w2_forward_r;
  data_t w2_old;
  data_t w2_merged;

  // The last written word, for a read of the same word in the write cycle
  data_t forward_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w2_valid_r <= 1'b0;
    end else begin
      w2_valid_r <= w1_keep && (w1_write_bytes != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (w1_valid_r) begin
      w2_id_r <= w1_id_r;
      w2_beat_r <= w1_beat_r;
      w2_bytes_r <= w1_write_bytes;
      w2_data_r <= w1_data_r;
      w2_forward_r <= w2_valid_r && (w2_id_r == w1_id_r) && (w2_beat_r == w1_beat_r);
    end
  end

  // The old word comes from the bank, or from the previous write when the
  // bank was read in the same cycle as that write and returned stale data.
  assign w2_old = w2_forward_r ? forward_data_r : i_read_data[w2_beat_r];

  always_comb begin
    for (int byte_index = 0; byte_index < BE_W; byte_index++) begin
      w2_merged[byte_index*8+:8] = w2_bytes_r[byte_index] ?
          w2_data_r[byte_index*8+:8] : w2_old[byte_index*8+:8];
    end
  end

  always_ff @(posedge i_clk) begin
    if (w2_valid_r) begin
      forward_data_r <= w2_merged;
    end
  end

  // Line state
  logic set_req;
  logic set_snp;
  logic set_mem;
  logic seen_req;
  logic seen_mem;

  assign set_req  = w1_valid_r && (w1_rank_r == RANK_REQ);
  assign set_snp  = w1_keep && (w1_rank_r == RANK_SNP);
  assign set_mem  = w1_valid_r && (w1_rank_r == RANK_MEM);
  assign seen_req = in_valid && (in_rank == RANK_REQ);
  assign seen_mem = in_valid && (in_rank == RANK_MEM);

  ahn_databuf_masks u_masks (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_alloc_valid     (i_alloc_valid),
      .i_alloc_id        (i_alloc.id),
      .i_alloc_src_id    (i_alloc.src_id),
      .i_alloc_copyback  (alloc_copyback),
      .i_binv_clear_valid(i_binv_clear_valid),
      .i_binv_clear_id   (i_binv_clear_id),
      .i_expect_req_data (i_expect_req_data),
      .i_expect_snp_data (i_expect_snp_data),
      .i_expect_mem_data (i_expect_mem_data),
      .i_set_req         (set_req),
      .i_set_snp         (set_snp),
      .i_set_mem         (set_mem),
      .i_set_id          (w1_id_r),
      .i_set_beat        (w1_beat_r),
      .i_set_be          (w1_be_r),
      .i_seen_req        (seen_req),
      .i_seen_mem        (seen_mem),
      .i_seen_id         (in_id),
      .i_seen_beat       (in_beat),
      .o_req_mask        (req_mask),
      .o_snp_mask        (snp_mask),
      .o_mem_mask        (mem_mask),
      .o_req_seen        (req_seen),
      .o_mem_seen        (mem_seen),
      .o_requester       (requester),
      .o_copyback        (copyback)
  );

  // Outputs
  assign o_stage_valid = w1_valid_r;
  assign o_stage_id = w1_id_r;
  assign o_stage_beat = w1_beat_r;
  assign o_read_valid = w1_need_old_r;
  assign o_write_valid = w2_valid_r;
  assign o_write_id = w2_id_r;
  assign o_write_beat = w2_beat_r;
  assign o_write_data = w2_merged;
  assign o_forward_data = forward_data_r;
  assign o_req_mask = req_mask;
  assign o_snp_mask = snp_mask;
  assign o_mem_mask = mem_mask;

`ifndef SYNTHESIS
  if (MEM_PORT == MEM_PORT_MESH) begin : g_mesh_check
    a_no_read_beat :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_mem_valid);
  end

  a_mem_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mem_valid && !o_mem_ready |=> i_mem_valid && $stable(
      {i_mem_id, i_mem_beat, i_mem_data}
  ));
  a_whole_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w1_valid_r && !w1_need_old_r && (w1_be_r != '0) |-> (w1_write_bytes == '1));
`endif

endmodule

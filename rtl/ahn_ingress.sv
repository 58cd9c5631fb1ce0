// Request ingress. Each cycle the head of the request queue is accepted,
// retried or answered with an error, and one request leaves either way. We
// check and decode a request in the cycle it enters the link's head register,
// so the decision starts from our own registers. Retries wait per requester
// and class for a credit, which the credit arbiter grants with an actual ID
// once admission allows. Within a cycle the head is decided first and the
// grant sees its effect.
module ahn_ingress
  import ahn_pkg::*;
  import ahn_ingress_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  node_t                        i_home_nid,
    input  logic          [ SLICE_W-1:0] i_slice_id,
    input  node_t                        i_rn_base,
    input  logic                         i_req_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // target and return fields are not needed at ingress
    input  req_flit_t                    i_req,
    input  logic                         i_req_next_load,
    input  req_flit_t                    i_req_next,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                         o_req_pop,
    output logic                         o_alloc_valid,
    output alloc_t                       o_alloc,
    input  logic                         i_retire_valid,
    input  retire_t                      i_retire,
    output logic                         o_rsp_valid,
    output rsp_flit_t                    o_rsp,
    input  logic                         i_rsp_ready,
    output logic                         o_dat_send_valid,
    output dat_send_t                    o_dat_send,
    input  logic                         i_dat_send_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // bandwidth and memory fields belong to other units
    input  cfg_t                         i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [NUM_PART-1:0] i_debt,
    output ingress_stat_t                o_stat,
    output err_event_t                   o_err
);

  localparam int unsigned RSP_DEPTH = 4;
  localparam int unsigned RSP_PTR_W = $clog2(RSP_DEPTH);
  localparam int unsigned RSP_COUNT_W = $clog2(RSP_DEPTH + 1);
  localparam int unsigned DAT_DEPTH = 2;

  typedef enum logic [1:0] {
    SHAPE_COMP,
    SHAPE_COMP_DBID,
    SHAPE_COMP_DATA,
    SHAPE_DBID_DATA
  } shape_e;

  // Decode of the flit entering the head register
  req_kind_e next_kind;
  logic credit_return;
  node_t rn_offset;
  logic source_ok;
  logic opcode_ok;
  logic size_ok;
  logic slice_ok;
  logic malformed;
  logic credited;
  rn_t next_rn;
  node_t stash_offset;
  logic stash_valid;
  class_t next_class;
  shape_e next_shape;
  err_code_e error_code;

  // Head as decoded
  logic source_ok_r;
  logic credit_return_r;
  logic malformed_r;
  logic credited_r;
  rn_t head_rn_r;
  class_t head_class_r;
  part_t head_part_r;
  shape_e head_shape_r;
  logic stash_valid_r;
  rn_t stash_rn_r;
  err_code_e error_code_r;

  // Head decision
  logic take;
  logic waiting;
  logic head_admit;
  logic accept_new;
  logic accept_credit;
  logic retry;
  logic retry_push;
  logic overflow;
  logic release_credit;
  logic drop_return;
  logic error_reply;
  logic error_event;
  logic rsp_push_head;
  logic dat_push;
  rsp_flit_t head_rsp;
  dat_send_t head_dat;

  // Admission
  part_mask_t admissible[NUM_CLASS];
  part_mask_t quota_ok[NUM_CLASS];
  part_mask_t admissible_after[NUM_CLASS];
  logic head_below_min;
  id_t head_id;
  logic credit_hit;
  id_t credit_id;
  logic credit_below_min;

  // Retry queues and credit arbiter
  retry_count_t queue_count[NUM_CLASS][NUM_RN];
  retry_cand_t queue_first[NUM_CLASS][NUM_RN];
  retry_cand_t queue_second[NUM_CLASS][NUM_RN];
  wait_count_t [NUM_CLASS-1:0][NUM_PART-1:0] waiting_r;
  wait_count_t [NUM_CLASS-1:0][NUM_PART-1:0] waiting_nxt;
  part_mask_t waiting_any[NUM_CLASS];
  part_mask_t offered_any[NUM_CLASS];
  logic grant_enable;
  logic grant;
  class_t grant_class;
  rn_t grant_rn;
  retry_idx_t grant_idx;
  retry_idx_t cand_idx[NUM_CLASS][NUM_RN];
  part_t grant_part;
  rsp_flit_t grant_rsp;

  // Response queue, two writes a cycle
  rsp_flit_t [RSP_DEPTH-1:0] rsp_queue_r;
  logic [RSP_PTR_W-1:0] rsp_read_r;
  logic [RSP_COUNT_W-1:0] rsp_count_r;
  logic rsp_pop;
  logic [RSP_PTR_W-1:0] rsp_write_head;
  logic [RSP_PTR_W-1:0] rsp_write_grant;

  // Error data sends
  logic dat_empty;
  logic dat_full;
  /* verilator lint_off UNUSEDSIGNAL */  // the full flag is enough for the error data queue
  logic [$clog2(DAT_DEPTH+1)-1:0] dat_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [$bits(dat_send_t)-1:0] dat_head_bits;

  // Registered outputs
  logic alloc_valid_r;
  alloc_t alloc_r;
  ingress_stat_t stat_r;
  err_event_t err_r;

  function automatic logic size_legal(input req_op_e opcode, input size_t size,
                                      input logic [LINE_OFFSET_W-1:0] offset);
    logic [LINE_OFFSET_W-1:0] mask;
    logic aligned;
    mask = LINE_OFFSET_W'((7'd1 << size) - 7'd1);
    aligned = (offset & mask) == '0;
    case (opcode)
      REQ_READ_NO_SNP, REQ_READ_ONCE, REQ_WRITE_NO_SNP_PTL, REQ_WRITE_UNIQUE_PTL:
      size_legal = (size <= 3'd6) && aligned;
      REQ_ATOMIC_COMPARE: size_legal = (size >= 3'd1) && (size <= 3'd5) && aligned;
      default: begin
        if (req_kind(opcode) == KIND_ATOMIC) begin
          size_legal = (size <= 3'd3) && aligned;
        end else begin
          size_legal = (size == 3'd6) && (offset == '0);
        end
      end
    endcase
  endfunction

  // Decode and check
  always_comb begin
    next_kind = req_kind(i_req_next.opcode);
    credit_return = i_req_next.opcode == REQ_PCRD_RETURN;
    rn_offset = i_req_next.src_id - i_rn_base;
    source_ok = rn_offset < node_t'(NUM_RN);
    next_rn = rn_offset[RN_W-1:0];
    stash_offset = i_req_next.stash_nid - i_rn_base;
    stash_valid = (next_kind == KIND_STASH) && i_req_next.stash_nid_valid &&
        (stash_offset < node_t'(NUM_RN)) && (stash_offset[RN_W-1:0] != next_rn);
    next_class = qos_class(i_req_next.qos);
    opcode_ok = req_supported(i_req_next.opcode);
    size_ok = size_legal(i_req_next.opcode, i_req_next.size, i_req_next.addr[LINE_OFFSET_W-1:0]);
    slice_ok = line_slice(pa_line(i_req_next.addr)) == i_slice_id;
    malformed = !source_ok || !opcode_ok || !size_ok || !slice_ok;
    credited = !i_req_next.allow_retry;

    if (next_kind == KIND_READ) begin
      next_shape = SHAPE_COMP_DATA;
    end else if ((next_kind == KIND_WRITE) || (next_kind == KIND_COPYBACK) ||
                 (i_req_next.opcode == REQ_WRITE_UNIQUE_FULL_STASH) || atomic_store(
            i_req_next.opcode
        )) begin
      next_shape = SHAPE_COMP_DBID;
    end else if (next_kind == KIND_ATOMIC) begin
      next_shape = SHAPE_DBID_DATA;
    end else begin
      next_shape = SHAPE_COMP;
    end

    // The code of any error the request can meet. A well-formed request can
    // only lack its credit or overflow its retry queue, and which one follows
    // from AllowRetry.
    if (!source_ok) begin
      error_code = ERR_BAD_SOURCE;
    end else if (credit_return) begin
      error_code = ERR_NO_CREDIT;
    end else if (!opcode_ok) begin
      error_code = ERR_BAD_OPCODE;
    end else if (!size_ok) begin
      error_code = ERR_BAD_SIZE;
    end else if (!slice_ok) begin
      error_code = ERR_BAD_SLICE;
    end else if (credited) begin
      error_code = ERR_NO_CREDIT;
    end else begin
      error_code = ERR_RETRY_OVERFLOW;
    end
  end

  // The head register of the link loads with the same enable, so these
  // always describe the flit at the head.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      source_ok_r <= 1'b0;
      credit_return_r <= 1'b0;
      malformed_r <= 1'b0;
      credited_r <= 1'b0;
      head_rn_r <= '0;
      head_class_r <= '0;
      head_part_r <= '0;
      head_shape_r <= SHAPE_COMP;
      stash_valid_r <= 1'b0;
      stash_rn_r <= '0;
      error_code_r <= ERR_NONE;
    end else if (i_req_next_load) begin
      source_ok_r <= source_ok;
      credit_return_r <= credit_return;
      malformed_r <= malformed;
      credited_r <= credited;
      head_rn_r <= next_rn;
      head_class_r <= next_class;
      head_part_r <= i_req_next.part_id;
      head_shape_r <= next_shape;
      stash_valid_r <= stash_valid;
      stash_rn_r <= stash_offset[RN_W-1:0];
      error_code_r <= error_code;
    end
  end

  // Accept, retry or answer
  always_comb begin
    take = i_req_valid && (rsp_count_r != RSP_COUNT_W'(RSP_DEPTH)) && !dat_full;
    waiting = waiting_r[head_class_r][head_part_r] != '0;
    head_admit = admissible[head_class_r][head_part_r];

    accept_new = 1'b0;
    accept_credit = 1'b0;
    retry = 1'b0;
    release_credit = 1'b0;
    drop_return = 1'b0;
    error_reply = 1'b0;
    if (take) begin
      if (credit_return_r) begin
        release_credit = source_ok_r && credit_hit;
        drop_return = !release_credit;
      end else if (malformed_r) begin
        error_reply = 1'b1;
        release_credit = credited_r && credit_hit;
      end else if (credited_r) begin
        accept_credit = credit_hit;
        error_reply   = !credit_hit;
      end else if (!waiting && head_admit) begin
        accept_new = 1'b1;
      end else begin
        retry = 1'b1;
      end
    end
    retry_push = retry && (queue_count[head_class_r][head_rn_r] != retry_count_t'(RETRY_DEPTH));
    overflow = retry && !retry_push;
    error_event = drop_return || error_reply || overflow;

    rsp_push_head = retry || (error_reply && (head_shape_r != SHAPE_COMP_DATA));
    dat_push = error_reply && ((head_shape_r == SHAPE_COMP_DATA) || (head_shape_r == SHAPE_DBID_DATA));
  end

  assign o_req_pop = take;

  // Head responses
  always_comb begin
    head_rsp = '0;
    head_rsp.qos = i_req.qos;
    head_rsp.tgt_id = i_req.src_id;
    head_rsp.src_id = i_home_nid;
    head_rsp.txn_id = i_req.txn_id;
    head_rsp.resp = RESP_I;
    head_rsp.fwd_state = RESP_I;
    if (retry) begin
      head_rsp.opcode = RSP_RETRY_ACK;
      head_rsp.resp_err = RESPERR_OK;
      head_rsp.pcrd_type = head_class_r;
      head_rsp.part_id = head_part_r;
    end else begin
      unique case (head_shape_r)
        SHAPE_COMP_DBID: head_rsp.opcode = RSP_COMP_DBID_RESP;
        SHAPE_DBID_DATA: head_rsp.opcode = RSP_DBID_RESP;
        default: head_rsp.opcode = RSP_COMP;
      endcase
      head_rsp.resp_err = RESPERR_NDERR;
      head_rsp.dbid = SINK_DBID;
    end

    head_dat = '0;
    head_dat.tgt_id = i_req.src_id;
    head_dat.txn_id = i_req.txn_id;
    head_dat.opcode = DAT_COMP_DATA;
    head_dat.resp = RESP_I;
    head_dat.resp_err = RESPERR_NDERR;
    head_dat.dbid = SINK_DBID;
    head_dat.qos = i_req.qos;
    head_dat.zero_data = 1'b1;
  end

  // Admission
  ahn_admission u_admission (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_quota_min       (i_cfg.quota_min),
      .i_quota_max       (i_cfg.quota_max),
      .i_debt            (i_debt),
      .i_waiting         (waiting_any),
      .i_offered         (offered_any),
      .o_admissible      (admissible),
      .o_quota_ok        (quota_ok),
      .o_admissible_after(admissible_after),
      .i_head_part       (head_part_r),
      .i_head_class      (head_class_r),
      .o_head_below_min  (head_below_min),
      .o_head_id         (head_id),
      .i_lookup_load     (i_req_next_load),
      .i_lookup_node     (i_req_next.src_id),
      .i_lookup_class    (credit_return ? i_req_next.pcrd_type : next_class),
      .i_lookup_part     (i_req_next.part_id),
      .o_credit_hit      (credit_hit),
      .o_credit_id       (credit_id),
      .o_credit_below_min(credit_below_min),
      .i_head_alloc      (accept_new),
      .i_credit_use      (accept_credit),
      .i_credit_release  (release_credit),
      .i_grant           (grant),
      .i_grant_node      (i_rn_base + node_t'(grant_rn)),
      .i_grant_class     (grant_class),
      .i_grant_part      (grant_part),
      .i_retire_valid    (i_retire_valid),
      .i_retire          (i_retire)
  );

  // Retry queues
  for (genvar c = 0; c < NUM_CLASS; c++) begin : g_class
    for (genvar r = 0; r < NUM_RN; r++) begin : g_rn
      ahn_retry_queue u_queue (
          .i_clk       (i_clk),
          .i_rst_n     (i_rst_n),
          .i_push      (retry_push && (head_class_r == class_t'(c)) && (head_rn_r == rn_t'(r))),
          .i_push_part (head_part_r),
          .i_remove    (grant && (grant_class == class_t'(c)) && (grant_rn == rn_t'(r))),
          .i_remove_idx(cand_idx[c][r]),
          .i_admissible(quota_ok[c]),
          .o_count     (queue_count[c][r]),
          .o_first     (queue_first[c][r]),
          .o_second    (queue_second[c][r])
      );
    end
  end

  // Credit arbiter, sees the head allocation of the same cycle
  assign grant_enable = rsp_count_r <= RSP_COUNT_W'(RSP_DEPTH - 2);

  ahn_credit_arb u_arb (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_first           (queue_first),
      .i_second          (queue_second),
      .i_admissible      (admissible),
      .i_admissible_after(admissible_after),
      .i_head_alloc      (accept_new),
      .i_enable          (grant_enable),
      .i_class_weight    (i_cfg.class_weight),
      .i_class_age_limit (i_cfg.class_age_limit),
      .o_grant_valid     (grant),
      .o_grant_class     (grant_class),
      .o_grant_rn        (grant_rn),
      .o_grant_idx       (grant_idx),
      .o_cand_idx        (cand_idx),
      .o_grant_part      (grant_part)
  );

  always_comb begin
    grant_rsp = '0;
    grant_rsp.qos = {grant_class, 2'b00};
    grant_rsp.tgt_id = i_rn_base + node_t'(grant_rn);
    grant_rsp.src_id = i_home_nid;
    grant_rsp.opcode = RSP_PCRD_GRANT;
    grant_rsp.resp_err = RESPERR_OK;
    grant_rsp.resp = RESP_I;
    grant_rsp.fwd_state = RESP_I;
    grant_rsp.pcrd_type = grant_class;
    grant_rsp.part_id = grant_part;
  end

  // Waiting retries per class and partition
  // The late grant picks one of the counts formed beforehand, so that no
  // adder follows it.
  always_comb begin
    for (int c = 0; c < NUM_CLASS; c++) begin
      for (int p = 0; p < NUM_PART; p++) begin
        logic push_hit;
        logic grant_hit;
        push_hit = retry_push && (head_class_r == class_t'(c)) && (head_part_r == part_t'(p));
        grant_hit = grant && (grant_class == class_t'(c)) && (grant_part == part_t'(p));
        waiting_nxt[c][p] = waiting_r[c][p];
        if (push_hit && !grant_hit) begin
          waiting_nxt[c][p] = waiting_r[c][p] + 1'b1;
        end else if (grant_hit && !push_hit) begin
          waiting_nxt[c][p] = waiting_r[c][p] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r <= '0;
    end else begin
      waiting_r <= waiting_nxt;
    end
  end

  // Waiting and offered partitions per class, for the turns of capped
  // partitions in admission
  always_comb begin
    for (int c = 0; c < NUM_CLASS; c++) begin
      offered_any[c] = '0;
      for (int p = 0; p < NUM_PART; p++) begin
        waiting_any[c][p] = waiting_r[c][p] != '0;
      end
      for (int r = 0; r < NUM_RN; r++) begin
        if (queue_first[c][r].valid) begin
          offered_any[c][queue_first[c][r].part_id] = 1'b1;
        end
      end
    end
  end

  // Response queue
  assign rsp_pop = o_rsp_valid && i_rsp_ready;
  assign rsp_write_head = rsp_read_r + RSP_PTR_W'(rsp_count_r);
  assign rsp_write_grant = rsp_write_head + RSP_PTR_W'(rsp_push_head);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_read_r  <= '0;
      rsp_count_r <= '0;
    end else begin
      rsp_read_r <= rsp_read_r + RSP_PTR_W'(rsp_pop);
      rsp_count_r <= rsp_count_r + RSP_COUNT_W'(rsp_push_head) + RSP_COUNT_W'(grant) -
                     RSP_COUNT_W'(rsp_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (rsp_push_head) begin
      rsp_queue_r[rsp_write_head] <= head_rsp;
    end
    if (grant) begin
      rsp_queue_r[rsp_write_grant] <= grant_rsp;
    end
  end

  assign o_rsp_valid = rsp_count_r != '0;
  assign o_rsp = rsp_queue_r[rsp_read_r];

  // Error data, both beats sent by the data buffer
  ahn_fifo #(
      .WIDTH($bits(dat_send_t)),
      .DEPTH(DAT_DEPTH)
  ) u_dat_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (dat_push),
      .i_data (head_dat),
      .i_pop  (o_dat_send_valid && i_dat_send_ready),
      .o_data (dat_head_bits),
      .o_empty(dat_empty),
      .o_full (dat_full),
      .o_count(dat_count)
  );

  assign o_dat_send_valid = !dat_empty;
  assign o_dat_send = dat_send_t'(dat_head_bits);

  // Allocation, statistics and error log
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_valid_r <= 1'b0;
      stat_r <= '0;
      err_r <= '0;
    end else begin
      alloc_valid_r <= accept_new || accept_credit;
      stat_r.retry <= retry;
      stat_r.retry_class <= head_class_r;
      stat_r.grant <= grant;
      stat_r.grant_class <= grant_class;
      err_r.valid <= error_event;
      err_r.code <= error_code_r;
      err_r.src_id <= i_req.src_id;
      err_r.addr <= i_req.addr;
      err_r.txn_id <= i_req.txn_id;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept_new || accept_credit) begin
      alloc_r.id <= accept_credit ? credit_id : head_id;
      alloc_r.rn <= head_rn_r;
      alloc_r.src_id <= i_req.src_id;
      alloc_r.txn_id <= i_req.txn_id;
      alloc_r.opcode <= i_req.opcode;
      alloc_r.size <= i_req.size;
      alloc_r.addr <= i_req.addr;
      alloc_r.qos <= i_req.qos;
      alloc_r.part_id <= head_part_r;
      alloc_r.below_min <= accept_credit ? credit_below_min : head_below_min;
      alloc_r.exp_comp_ack <= i_req.exp_comp_ack;
      alloc_r.excl <= i_req.excl;
      alloc_r.snoop_me <= i_req.snoop_me;
      alloc_r.stash_nid_valid <= i_req.stash_nid_valid;
      alloc_r.stash_nid <= i_req.stash_nid;
      alloc_r.stash_valid <= stash_valid_r;
      alloc_r.stash_rn <= stash_rn_r;
    end
  end

  assign o_alloc_valid = alloc_valid_r;
  assign o_alloc = alloc_r;
  assign o_stat = stat_r;
  assign o_err = err_r;

`ifndef SYNTHESIS
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_pop |-> i_req_valid);
  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {
        accept_new,
        accept_credit,
        retry,
        error_reply,
        drop_return,
        release_credit && credit_return_r
      }
  ));
  a_decoded_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_valid |-> (head_class_r == qos_class(
      i_req.qos
  )) && (head_part_r == i_req.part_id) && (head_rn_r == rn_t'(i_req.src_id - i_rn_base)) &&
      (credit_return_r == (i_req.opcode == REQ_PCRD_RETURN)) && (credited_r == !i_req.allow_retry));
  a_rsp_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_count_r <= RSP_COUNT_W'(RSP_DEPTH));
  a_rsp_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(rsp_count_r) + 32'(rsp_push_head) + 32'(grant) <= RSP_DEPTH);
  a_rsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rsp_valid && !i_rsp_ready |=> o_rsp_valid && $stable(
      o_rsp
  ));
  a_dat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dat_send_valid && !i_dat_send_ready |=> o_dat_send_valid && $stable(
      o_dat_send
  ));
  a_grant_has_waiter :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grant |-> waiting_r[grant_class][grant_part] != '0);
  a_grant_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grant |-> retry_count_t'(grant_idx) < queue_count[grant_class][grant_rn]);
  a_grant_own_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grant |-> cand_idx[grant_class][grant_rn] == grant_idx);
`endif

endmodule

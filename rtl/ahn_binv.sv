// Back-invalidation: eight slots on IDs 88 to 95, each holding a line the
// filter evicted. A slot waits for a head of its line that has already looked
// up, snoops every holder with SnpCleanInvalid, writes dirty data back to memory
// outside the token buckets and then retires, which frees parked lookups.
module ahn_binv
  import ahn_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_victim_valid,
    input  victim_t                       i_victim,
    output binv_slot_t     [NUM_BINV-1:0] o_slots,
    output logic           [NUM_BINV-1:0] o_free,
    output logic           [NUM_BINV-1:0] o_slot_retire,
    output logic                          o_search_valid,
    output hazard_search_t                o_search,
    input  logic                          i_found_valid,
    input  hazard_found_t                 i_found,
    input  logic                          i_retire_valid,
    input  retire_t                       i_retire,
    output logic                          o_snp_job_valid,
    output snp_job_t                      o_snp_job,
    input  logic                          i_snp_job_ready,
    input  logic                          i_snp_done_valid,
    input  snp_done_t                     i_snp_done,
    output logic                          o_mem_req_valid,
    output mem_req_t                      o_mem_req,
    input  logic                          i_mem_req_ready,
    input  logic                          i_mem_done_valid,
    input  mem_done_t                     i_mem_done,
    output logic                          o_db_clear_valid,
    output id_t                           o_db_clear_id
);

  typedef enum logic [2:0] {
    SLOT_FREE,
    SLOT_SEARCH,
    SLOT_FOUND,
    SLOT_HEAD,
    SLOT_SNOOP,
    SLOT_SNOOP_WAIT,
    SLOT_MEMORY,
    SLOT_MEMORY_WAIT
  } slot_state_e;

  localparam qos_t HOME_QOS = {CLASS_W'(TOP_CLASS), 2'b00};

  slot_state_e [NUM_BINV-1:0] state_r;
  slot_state_e [NUM_BINV-1:0] state_nxt;
  line_t [NUM_BINV-1:0] line_r;
  rn_mask_t [NUM_BINV-1:0] presence_r;
  id_t [NUM_BINV-1:0] head_r;
  logic [NUM_BINV-1:0] partial_r;
  logic [NUM_BINV-1:0] retire_r;
  logic [NUM_BINV-1:0] retire_nxt;
  logic clear_valid_r;
  binv_t clear_slot_r;

  logic [NUM_BINV-1:0] want_search;
  logic [NUM_BINV-1:0] want_snoop;
  logic [NUM_BINV-1:0] want_memory;
  binv_t search_slot;
  binv_t snoop_pick;
  binv_t memory_pick;
  binv_t snoop_slot;
  binv_t memory_slot;
  logic snoop_hold_r;
  binv_t snoop_hold_slot_r;
  logic memory_hold_r;
  binv_t memory_hold_slot_r;
  logic snoop_taken;
  logic memory_taken;
  logic done_is_ours;
  binv_t done_slot;
  logic memory_done_is_ours;
  binv_t memory_done_slot;

  function automatic id_t slot_id(input binv_t slot);
    slot_id = ID_W'(BINV_ID_BASE) + ID_W'(slot);
  endfunction

  function automatic logic is_binv_id(input id_t id);
    is_binv_id = id >= ID_W'(BINV_ID_BASE);
  endfunction

  // Requests from the slots, lowest slot first
  always_comb begin
    for (int unsigned slot = 0; slot < NUM_BINV; slot++) begin
      want_search[slot] = state_r[slot] == SLOT_SEARCH;
      want_snoop[slot]  = (state_r[slot] == SLOT_SNOOP) && (presence_r[slot] != '0);
      want_memory[slot] = state_r[slot] == SLOT_MEMORY;
    end

    search_slot = '0;
    snoop_pick  = '0;
    memory_pick = '0;
    for (int signed slot = NUM_BINV - 1; slot >= 0; slot--) begin
      if (want_search[slot]) begin
        search_slot = BINV_W'(slot);
      end
      if (want_snoop[slot]) begin
        snoop_pick = BINV_W'(slot);
      end
      if (want_memory[slot]) begin
        memory_pick = BINV_W'(slot);
      end
    end
  end

  // A request that waits for ready keeps its slot, so the payload holds
  assign snoop_slot  = snoop_hold_r ? snoop_hold_slot_r : snoop_pick;
  assign memory_slot = memory_hold_r ? memory_hold_slot_r : memory_pick;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snoop_hold_r <= 1'b0;
      snoop_hold_slot_r <= '0;
      memory_hold_r <= 1'b0;
      memory_hold_slot_r <= '0;
    end else begin
      snoop_hold_r <= o_snp_job_valid && !i_snp_job_ready;
      snoop_hold_slot_r <= snoop_slot;
      memory_hold_r <= o_mem_req_valid && !i_mem_req_ready;
      memory_hold_slot_r <= memory_slot;
    end
  end

  // Hazard search
  assign o_search_valid = |want_search;
  assign o_search.slot  = search_slot;
  assign o_search.line  = line_r[search_slot];

  // Snoop job
  always_comb begin
    o_snp_job = '0;
    o_snp_job.id = slot_id(snoop_slot);
    o_snp_job.line = line_r[snoop_slot];
    o_snp_job.opcode = SNP_CLEAN_INVALID;
    o_snp_job.targets = presence_r[snoop_slot];
    o_snp_job.qos = HOME_QOS;
  end

  assign o_snp_job_valid = |want_snoop;
  assign snoop_taken = o_snp_job_valid && i_snp_job_ready;

  // Memory write of the collected data
  always_comb begin
    o_mem_req = '0;
    o_mem_req.id = slot_id(memory_slot);
    o_mem_req.op = partial_r[memory_slot] ? MEM_WRITE_PTL : MEM_WRITE_FULL;
    o_mem_req.line = line_r[memory_slot];
    o_mem_req.qos = HOME_QOS;
    o_mem_req.return_resp = RESP_I;
    o_mem_req.bypass_tokens = 1'b1;
  end

  assign o_mem_req_valid = |want_memory;
  assign memory_taken = o_mem_req_valid && i_mem_req_ready;

  assign done_is_ours = i_snp_done_valid && is_binv_id(i_snp_done.id);
  assign done_slot = BINV_W'(i_snp_done.id - ID_W'(BINV_ID_BASE));
  assign memory_done_is_ours = i_mem_done_valid && is_binv_id(i_mem_done.id);
  assign memory_done_slot = BINV_W'(i_mem_done.id - ID_W'(BINV_ID_BASE));

  // Slot states
  always_comb begin
    state_nxt  = state_r;
    retire_nxt = '0;
    for (int unsigned slot = 0; slot < NUM_BINV; slot++) begin
      unique case (state_r[slot])
        SLOT_FREE: begin
          if (i_victim_valid && (i_victim.slot == BINV_W'(slot))) begin
            state_nxt[slot] = SLOT_SEARCH;
          end
        end

        SLOT_SEARCH: begin
          if (search_slot == BINV_W'(slot)) begin
            state_nxt[slot] = SLOT_FOUND;
          end
        end

        // A head that retires in the answer cycle needs no wait
        SLOT_FOUND: begin
          if (i_found_valid && (i_found.slot == BINV_W'(slot))) begin
            if (i_found.hit && !(i_retire_valid && (i_retire.id == i_found.id))) begin
              state_nxt[slot] = SLOT_HEAD;
            end else begin
              state_nxt[slot] = SLOT_SNOOP;
            end
          end
        end

        SLOT_HEAD: begin
          if (i_retire_valid && (i_retire.id == head_r[slot])) begin
            state_nxt[slot] = SLOT_SNOOP;
          end
        end

        // Nobody to snoop: nothing to write either
        SLOT_SNOOP: begin
          if (presence_r[slot] == '0) begin
            state_nxt[slot]  = SLOT_FREE;
            retire_nxt[slot] = 1'b1;
          end else if (snoop_taken && (snoop_slot == BINV_W'(slot))) begin
            state_nxt[slot] = SLOT_SNOOP_WAIT;
          end
        end

        // Data with a snoop error is not written back as good data
        SLOT_SNOOP_WAIT: begin
          if (done_is_ours && (done_slot == BINV_W'(slot))) begin
            if (i_snp_done.data_valid && i_snp_done.data_dirty && !i_snp_done.err) begin
              state_nxt[slot] = SLOT_MEMORY;
            end else begin
              state_nxt[slot]  = SLOT_FREE;
              retire_nxt[slot] = 1'b1;
            end
          end
        end

        SLOT_MEMORY: begin
          if (memory_taken && (memory_slot == BINV_W'(slot))) begin
            state_nxt[slot] = SLOT_MEMORY_WAIT;
          end
        end

        SLOT_MEMORY_WAIT: begin
          if (memory_done_is_ours && (memory_done_slot == BINV_W'(slot))) begin
            state_nxt[slot]  = SLOT_FREE;
            retire_nxt[slot] = 1'b1;
          end
        end

        default: begin
          state_nxt[slot] = SLOT_FREE;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= {NUM_BINV{SLOT_FREE}};
      retire_r <= '0;
      clear_valid_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      retire_r <= retire_nxt;
      clear_valid_r <= i_victim_valid;
    end
  end

  // Slot records
  always_ff @(posedge i_clk) begin
    if (i_victim_valid) begin
      line_r[i_victim.slot] <= i_victim.line;
      presence_r[i_victim.slot] <= i_victim.presence;
      clear_slot_r <= i_victim.slot;
    end
    for (int unsigned slot = 0; slot < NUM_BINV; slot++) begin
      if ((state_r[slot] == SLOT_FOUND) && i_found_valid && (i_found.slot == BINV_W'(slot))) begin
        head_r[slot] <= i_found.id;
      end
      if ((state_r[slot] == SLOT_SNOOP_WAIT) && done_is_ours && (done_slot == BINV_W'(slot))) begin
        partial_r[slot] <= !i_snp_done.data_full;
      end
    end
  end

  // Slot table for the filter, buffer line clear
  always_comb begin
    for (int unsigned slot = 0; slot < NUM_BINV; slot++) begin
      o_free[slot] = state_r[slot] == SLOT_FREE;
      o_slots[slot].valid = state_r[slot] != SLOT_FREE;
      o_slots[slot].line = line_r[slot];
    end
  end

  assign o_slot_retire = retire_r;
  assign o_db_clear_valid = clear_valid_r;
  assign o_db_clear_id = slot_id(clear_slot_r);

  logic unused_inputs;
  assign unused_inputs = ^{i_victim.state, i_victim.owner, i_retire.part_id, i_retire.req_class, i_snp_done.holders,
                           i_snp_done.dirty_owner_valid, i_snp_done.dirty_owner, i_snp_done.fwded,
                           i_snp_done.fwd_state, i_snp_done.data_pull, i_mem_done.op, i_mem_done.err};

`ifndef SYNTHESIS
  a_victim_to_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_victim_valid |-> o_free[i_victim.slot]);
  a_found_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_found_valid |-> (state_r[i_found.slot] == SLOT_FOUND));
  a_search_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_search_valid |=> i_found_valid);
  a_snoop_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_is_ours |-> (state_r[done_slot] == SLOT_SNOOP_WAIT));
  a_memory_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      memory_done_is_ours |-> (state_r[memory_done_slot] == SLOT_MEMORY_WAIT));
  a_retire_frees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_slot_retire & ~o_free) == '0);
  a_snoop_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_snp_job_valid && !i_snp_job_ready) |=> (o_snp_job_valid && $stable(
      o_snp_job
  )));
  a_memory_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_mem_req_valid && !i_mem_req_ready) |=> (o_mem_req_valid && $stable(
      o_mem_req
  )));
`endif

endmodule

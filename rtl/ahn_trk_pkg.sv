// Tracker entry state and flow rules
package ahn_trk_pkg;
  import ahn_pkg::*;

  localparam int unsigned TRK_ENTRIES = NUM_REQ_ID;
  localparam int unsigned TRK_GROUP = 11;

  // Work an entry still has to issue, one bit per output
  typedef struct packed {
    logic snp;
    logic mem;
    logic rsp;
    logic dat;
    logic upd;
    logic alu;
  } trk_todo_t;

  // Messages an entry still waits for
  typedef struct packed {
    logic lookup;
    logic snp;
    logic mem;
    logic wdata;
    logic ack;
    logic sent;
    logic upd;
    logic alu;
  } trk_owed_t;

  // Request fields kept from allocation
  typedef struct packed {
    rn_t     rn;
    node_t   src_id;
    txn_t    txn_id;
    req_op_e opcode;
    line_t   line;
    qos_t    qos;
    part_t   part_id;
    logic    below_min;
    logic    excl;
    logic    stash_valid;
    rn_t     stash_rn;
    node_t   stash_nid;
    logic    snoop_me;
  } trk_req_t;

  // Filter view of the line, first the lookup result and later the update
  typedef struct packed {
    logic      broadcast;
    sf_state_e state;
    rn_t       owner;
    rn_mask_t  presence;
  } trk_view_t;

  // Results gathered from snoops, memory and write data
  typedef struct packed {
    logic snp_done;
    logic snp_fwded;
    logic snp_data;
    logic snp_full;
    logic snp_dirty;
    logic snp_kept_dirty;
    logic snp_err;
    logic mem_read_done;
    logic mem_write_done;
    logic mem_err;
    logic wdata_dirty;
    logic wdata_partial;
    logic wdata_err;
    logic stash_done;
    logic stash_pulled;
    logic acked;
    logic alu_done;
    logic wdata_done;
    logic purge_owed;
    logic purge_self;
    logic purge_done;
  } trk_result_t;

  // Message contents, loaded with the to-do bit they belong to
  typedef struct packed {
    resp_e    grant_resp;
    resperr_e grant_err;
    logic     excl_fail;
    snp_op_e  snp_opcode;
    logic     snp_fwd;
    mem_op_e  mem_op;
    resp_e    mem_resp;
    rsp_op_e  rsp_opcode;
    resp_e    rsp_resp;
    resperr_e rsp_err;
    resp_e    dat_resp;
    resperr_e dat_err;
    logic     alu_bad;
    logic     snp_purge;
    logic     purge_self;
  } trk_action_t;

  typedef struct packed {
    trk_todo_t   todo;
    trk_owed_t   owed;
    trk_action_t action;
  } trk_step_t;

  // Request bits decoded once at allocation
  typedef struct packed {
    logic atomic;
    logic copyback;
    logic stash_ack;
    logic comp_after_ack;
  } trk_flags_t;

  // What a snoop done message leaves in the entry
  typedef struct packed {
    logic      update;
    trk_view_t view;
    logic      fwded;
    logic      data;
    logic      full;
    logic      dirty;
    logic      kept_dirty;
    logic      err;
    logic      stash;
    logic      pulled;
    logic      purge;
    logic      purge_self;
  } trk_snooped_t;

  // A compare per bit rather than a shift, because Yosys's SHARE pass stalls
  // on the shifts that every flow rule would otherwise carry.
  function automatic rn_mask_t rn_bit(input rn_t rn);
    for (int i = 0; i < NUM_RN; i++) begin
      rn_bit[i] = (rn == rn_t'(i));
    end
  endfunction

  function automatic rn_t rn_encode(input rn_mask_t mask);
    rn_encode = '0;
    for (int i = 0; i < NUM_RN; i++) begin
      if (mask[i]) begin
        rn_encode = rn_encode | rn_t'(i);
      end
    end
  endfunction

  function automatic logic rn_single(input rn_mask_t mask);
    rn_single = (mask != '0) && ((mask & (mask - 1'b1)) == '0);
  endfunction

  function automatic snp_op_e write_unique_snoop(input req_op_e opcode);
    write_unique_snoop = (opcode == REQ_WRITE_UNIQUE_FULL) ? SNP_MAKE_INVALID : SNP_UNIQUE;
  endfunction

  // Snoop opcodes of the read classes
  function automatic snp_op_e read_fwd_snoop(input req_op_e opcode);
    unique case (opcode)
      REQ_READ_ONCE: read_fwd_snoop = SNP_ONCE_FWD;
      REQ_READ_CLEAN: read_fwd_snoop = SNP_CLEAN_FWD;
      REQ_READ_NOT_SHARED_DIRTY: read_fwd_snoop = SNP_NOT_SHARED_DIRTY_FWD;
      default: read_fwd_snoop = SNP_SHARED_FWD;
    endcase
  endfunction

  function automatic snp_op_e read_home_snoop(input req_op_e opcode);
    unique case (opcode)
      REQ_READ_ONCE: read_home_snoop = SNP_ONCE;
      REQ_READ_CLEAN: read_home_snoop = SNP_CLEAN;
      REQ_READ_NOT_SHARED_DIRTY: read_home_snoop = SNP_NOT_SHARED_DIRTY;
      REQ_READ_UNIQUE: read_home_snoop = SNP_UNIQUE;
      default: read_home_snoop = SNP_SHARED;
    endcase
  endfunction

  // State a reader gets once other copies are dealt with
  function automatic resp_e read_grant(input req_op_e opcode);
    unique case (opcode)
      REQ_READ_NO_SNP, REQ_READ_ONCE: read_grant = RESP_I;
      REQ_READ_UNIQUE: read_grant = RESP_UC;
      default: read_grant = RESP_SC;
    endcase
  endfunction

  // Broadcast read snoops let a clean holder return its copy
  function automatic logic snoop_ret_to_src(input snp_op_e opcode);
    unique case (opcode)
      SNP_SHARED, SNP_CLEAN, SNP_ONCE, SNP_NOT_SHARED_DIRTY: snoop_ret_to_src = 1'b1;
      default: snoop_ret_to_src = 1'b0;
    endcase
  endfunction

  // Requests that leave no copy but the requester's
  function automatic logic takes_unique(input req_op_e opcode);
    takes_unique = (opcode == REQ_CLEAN_UNIQUE) || (opcode == REQ_MAKE_UNIQUE);
  endfunction

  // Requests that leave no copy at all
  function automatic logic invalidates_all(input req_op_e opcode);
    unique case (opcode)
      REQ_CLEAN_INVALID, REQ_MAKE_INVALID, REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL:
      invalidates_all = 1'b1;
      default: invalidates_all = (req_kind(opcode) == KIND_ATOMIC);
    endcase
  endfunction

  function automatic snp_op_e dataless_snoop(input req_op_e opcode);
    unique case (opcode)
      REQ_CLEAN_SHARED: dataless_snoop = SNP_CLEAN_SHARED;
      REQ_CLEAN_INVALID, REQ_CLEAN_UNIQUE: dataless_snoop = SNP_CLEAN_INVALID;
      default: dataless_snoop = SNP_MAKE_INVALID;
    endcase
  endfunction

  function automatic dat_op_e wdata_opcode(input req_op_e opcode);
    if (req_kind(opcode) == KIND_COPYBACK) begin
      wdata_opcode = DAT_COPY_BACK_WR_DATA;
    end else begin
      wdata_opcode = DAT_NON_COPY_BACK_WR_DATA;
    end
  endfunction

  // Step builders
  function automatic trk_step_t with_snoop(input trk_step_t step, input snp_op_e opcode,
                                           input logic fwd);
    with_snoop = step;
    with_snoop.todo.snp = 1'b1;
    with_snoop.owed.snp = 1'b1;
    with_snoop.action.snp_opcode = opcode;
    with_snoop.action.snp_fwd = fwd;
  endfunction

  // Follow-up after a lost dirty line
  function automatic trk_step_t with_purge(input trk_step_t step, input logic self);
    with_purge = with_snoop(step, SNP_CLEAN_INVALID, 1'b0);
    with_purge.action.snp_purge = 1'b1;
    with_purge.action.purge_self = self;
  endfunction

  // A DMT read gets no receipt, so nothing is owed for it.
  function automatic trk_step_t with_mem(input trk_step_t step, input mem_op_e op,
                                         input resp_e resp);
    with_mem = step;
    with_mem.todo.mem = 1'b1;
    with_mem.owed.mem = (op != MEM_READ_DMT);
    with_mem.action.mem_op = op;
    with_mem.action.mem_resp = resp;
  endfunction

  function automatic trk_step_t with_rsp(input trk_step_t step, input rsp_op_e opcode,
                                         input resp_e resp, input resperr_e err);
    with_rsp = step;
    with_rsp.todo.rsp = 1'b1;
    with_rsp.action.rsp_opcode = opcode;
    with_rsp.action.rsp_resp = resp;
    with_rsp.action.rsp_err = err;
  endfunction

  function automatic trk_step_t with_update(input trk_step_t step);
    with_update = step;
    with_update.todo.upd = 1'b1;
    with_update.owed.upd = 1'b1;
  endfunction

  function automatic trk_step_t with_dat(input trk_step_t step, input resp_e resp,
                                         input resperr_e err);
    with_dat = step;
    with_dat.todo.dat = 1'b1;
    with_dat.owed.sent = 1'b1;
    with_dat.action.dat_resp = resp;
    with_dat.action.dat_err = err;
  endfunction

  function automatic trk_step_t with_alu(input trk_step_t step, input logic line_bad);
    with_alu = step;
    with_alu.todo.alu = 1'b1;
    with_alu.owed.alu = 1'b1;
    with_alu.action.alu_bad = line_bad;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // The rules take whole records and read only the fields their class needs.
  // Other holders a request must snoop
  function automatic logic snoops_others(input trk_req_t req, input trk_view_t view);
    snoops_others = view.broadcast || ((view.presence & ~rn_bit(req.rn)) != '0);
  endfunction

  function automatic trk_view_t lookup_view(input sf_rsp_t look);
    lookup_view.broadcast = look.broadcast;
    lookup_view.state = look.hit ? look.state : SF_I;
    lookup_view.owner = look.owner;
    lookup_view.presence = look.hit ? look.presence : '0;
  endfunction

  // Atomics. The lookup answers DBIDResp and snoops every other holder, and R
  // as well with SnoopMe. With nobody to snoop, the home read and the update
  // go out at once.
  function automatic trk_step_t flow_start_atomic(input trk_req_t req, input trk_view_t view,
                                                  input trk_step_t start);
    trk_step_t step;
    step = with_rsp(start, RSP_DBID_RESP, RESP_I, RESPERR_OK);
    step.owed.wdata = 1'b1;
    if (snoops_others(req, view) || req.snoop_me) begin
      step = with_snoop(step, SNP_UNIQUE, 1'b0);
    end else begin
      step = with_mem(step, MEM_READ_HOME, RESP_I);
      if (view.state != SF_I) begin
        step = with_update(step);
      end
    end
    flow_start_atomic = step;
  endfunction

  // The line is fetched while the operand may still be on its way, and the
  // ALU runs once both are in. A full snooped line without error needs no
  // home read, and a snoop error makes the line bad without one. After the
  // ALU a good line is written in full. After a home read error only the
  // snooped dirty bytes are written, and after a snoop error nothing is.
  function automatic trk_step_t flow_next_atomic(input trk_req_t req, input trk_result_t result);
    logic line_bad;
    logic store;
    logic write_full;
    logic write_partial;
    resperr_e dat_err;
    trk_step_t step;
    step = '0;
    line_bad = result.snp_err || result.mem_err;
    store = atomic_store(req.opcode);
    write_full = !line_bad;
    write_partial = result.mem_err && !result.snp_err && result.snp_dirty;
    dat_err = line_bad ? RESPERR_DERR : (result.wdata_err ? RESPERR_NDERR : RESPERR_OK);
    if (!result.alu_done) begin
      if (!result.snp_err && !result.mem_read_done && !(result.snp_data && result.snp_full)) begin
        step = with_mem(step, MEM_READ_HOME, RESP_I);
      end else if (result.wdata_done) begin
        step = with_alu(step, line_bad);
      end
    end else if ((write_full || write_partial) && !result.mem_write_done) begin
      step = with_mem(step, write_full ? MEM_WRITE_FULL : MEM_WRITE_PTL, RESP_I);
      if (!store) begin
        step = with_dat(step, RESP_I, dat_err);
      end
    end else if (store) begin
      step = with_rsp(step, RSP_COMP, RESP_I,
                      (line_bad || result.wdata_err) ? RESPERR_NDERR : RESPERR_OK);
    end else if (!result.mem_write_done) begin
      step = with_dat(step, RESP_I, dat_err);
    end
    flow_next_atomic = step;
  endfunction

  // First step, taken when the lookup result arrives. The monitor result is
  // read in the same cycle, which is the serialization point of the line.
  function automatic trk_step_t flow_start(input trk_req_t req, input trk_view_t view,
                                           input logic monitor_pass);
    rn_mask_t others;
    logic owned;
    logic snoop_others;
    logic snoop_dataless;
    logic excl_store;
    trk_step_t step;
    others = view.presence & ~rn_bit(req.rn);
    owned = ((view.state == SF_O) || (view.state == SF_U)) && (view.owner != req.rn);
    snoop_others = snoops_others(req, view);
    snoop_dataless = (req.opcode == REQ_CLEAN_SHARED) ? (view.broadcast || owned) : snoop_others;
    excl_store = req.excl && ((req.opcode == REQ_CLEAN_UNIQUE) ||
                              (req.opcode == REQ_WRITE_NO_SNP_FULL) ||
                              (req.opcode == REQ_WRITE_NO_SNP_PTL));
    step = '0;
    step.action.grant_err = (excl_store && monitor_pass) ? RESPERR_EXOK : RESPERR_OK;
    step.action.excl_fail = excl_store && !monitor_pass;
    unique case (req_kind(
        req.opcode
    ))
      KIND_READ: begin
        step.owed.ack = 1'b1;
        step.action.grant_resp = read_grant(req.opcode);
        if (req.opcode == REQ_READ_NO_SNP) begin
          step = with_mem(step, MEM_READ_DMT, RESP_I);
        end else if (view.broadcast) begin
          step = with_snoop(step, read_home_snoop(req.opcode), 1'b0);
        end else if (req.opcode == REQ_READ_UNIQUE) begin
          if (others != '0) begin
            step = with_snoop(step, SNP_UNIQUE, 1'b0);
          end else begin
            step = with_mem(step, MEM_READ_DMT, RESP_UC);
          end
        end else if (owned) begin
          step = with_snoop(step, read_fwd_snoop(req.opcode), 1'b1);
        end else if (req.opcode == REQ_READ_ONCE) begin
          step = with_mem(step, MEM_READ_DMT, RESP_I);
        end else begin
          step = with_mem(step, MEM_READ_DMT, (others == '0) ? RESP_UC : RESP_SC);
        end
      end
      KIND_COPYBACK: begin
        step = with_rsp(step, RSP_COMP_DBID_RESP, RESP_I, RESPERR_OK);
        step.owed.wdata = 1'b1;
      end
      KIND_DATALESS: begin
        step.action.grant_resp = takes_unique(req.opcode) ? RESP_UC : RESP_I;
        step.owed.ack = takes_unique(req.opcode);
        if (step.action.excl_fail) begin
          step = with_rsp(step, RSP_COMP, RESP_SC, RESPERR_OK);
        end else if (req.opcode == REQ_EVICT) begin
          step = with_rsp(step, RSP_COMP, RESP_I, RESPERR_OK);
        end else if (snoop_dataless) begin
          step = with_snoop(step, dataless_snoop(req.opcode), 1'b0);
        end else begin
          // An exclusive CleanUnique made no lookup write, so it records R as
          // the owner by update even when there was nothing to snoop.
          step = with_rsp(step, RSP_COMP, step.action.grant_resp, step.action.grant_err);
          if ((invalidates_all(req.opcode) || excl_store) && (view.state != SF_I)) begin
            step = with_update(step);
          end
        end
      end
      KIND_WRITE: begin
        // A WriteUnique snoops only once its data has arrived without error,
        // so bad write data never costs another holder its dirty line.
        step = with_rsp(step, RSP_DBID_RESP, RESP_I, RESPERR_OK);
        step.owed.wdata = 1'b1;
        if (invalidates_all(req.opcode) && !snoop_others && (view.state != SF_I)) begin
          step = with_update(step);
        end
      end
      KIND_ATOMIC: step = flow_start_atomic(req, view, step);
      default: begin
      end
    endcase
    flow_start = step;
  endfunction

  // View an entry keeps from its lookup. An update sent with the first step
  // writes I for an invalidating request and U for the requester alone after
  // an exclusive CleanUnique.
  function automatic trk_view_t flow_start_view(input trk_req_t req, input trk_view_t view,
                                                input trk_step_t step);
    flow_start_view = view;
    if (step.todo.upd && invalidates_all(req.opcode)) begin
      flow_start_view.state = SF_I;
      flow_start_view.presence = '0;
    end else if (step.todo.upd && takes_unique(req.opcode)) begin
      flow_start_view.state = SF_U;
      flow_start_view.owner = req.rn;
      flow_start_view.presence = rn_bit(req.rn);
    end
  endfunction

  // Narrow a view to the holders that answered a non-forwarding snoop.
  // A lone holder may have kept a unique copy, so it is recorded as owner in U.
  function automatic trk_view_t view_of_holders(input trk_view_t view, input rn_mask_t holders,
                                                input logic kept_dirty, input rn_t dirty_owner);
    view_of_holders = view;
    view_of_holders.presence = holders;
    if (holders == '0) begin
      view_of_holders.state = SF_I;
    end else if (rn_single(holders)) begin
      view_of_holders.state = SF_U;
      view_of_holders.owner = rn_encode(holders);
    end else if (kept_dirty) begin
      view_of_holders.state = SF_O;
      view_of_holders.owner = dirty_owner;
    end else begin
      view_of_holders.state = SF_S;
    end
  endfunction

  // Requests that can leave a clean copy of dirty data lost to a snoop error
  function automatic logic purge_class(input req_op_e opcode);
    unique case (opcode)
      REQ_CLEAN_SHARED, REQ_CLEAN_UNIQUE, REQ_READ_ONCE, REQ_READ_CLEAN, REQ_READ_NOT_SHARED_DIRTY,
          REQ_READ_SHARED:
      purge_class = 1'b1;
      default: purge_class = 1'b0;
    endcase
  endfunction

  // Record a snoop done message and work out the filter update. After a lost
  // dirty line the update waits for the follow-up snoop, which takes every
  // good copy of the line except one R may keep.
  function automatic trk_snooped_t flow_snooped(input trk_req_t req, input trk_view_t view,
                                                input trk_action_t action, input snp_done_t done);
    rn_mask_t self;
    rn_mask_t owner_bit;
    logic owner_lost;
    logic purge_self;
    logic read_keeps;
    rn_mask_t purge_mask;
    trk_snooped_t info;
    self = rn_bit(req.rn);
    owner_bit = rn_bit(view.owner);
    owner_lost = !done.holders[view.owner];
    info.update = 1'b0;
    info.stash = 1'b0;
    info.pulled = 1'b0;
    info.purge = 1'b0;
    info.purge_self = 1'b0;
    info.view = view;
    info.fwded = done.fwded;
    info.data = done.data_valid;
    info.full = done.data_full;
    info.dirty = done.data_dirty;
    info.kept_dirty = done.dirty_owner_valid;
    info.err = done.err;
    if (req_kind(req.opcode) == KIND_READ) begin
      if (req.opcode == REQ_READ_UNIQUE) begin
        info.update = 1'b1;
        info.view.state = SF_U;
        info.view.owner = req.rn;
        info.view.presence = self;
      end else if (view.broadcast) begin
        info.update = 1'b1;
        if (req.opcode == REQ_READ_ONCE) begin
          info.view = view_of_holders(view, done.holders, done.dirty_owner_valid, done.dirty_owner);
        end else begin
          info.view.presence = done.holders | self;
          info.view.state = done.dirty_owner_valid ? SF_O : SF_S;
          info.view.owner = done.dirty_owner_valid ? done.dirty_owner : req.rn;
        end
      end else if (action.snp_fwd) begin
        if (req.opcode == REQ_READ_ONCE) begin
          if (owner_lost) begin
            info.update = 1'b1;
            info.view.presence = view.presence & ~owner_bit;
            info.view.state = ((view.presence & ~owner_bit) != '0) ? SF_S : SF_I;
          end
        end else if (!done.dirty_owner_valid) begin
          info.update = 1'b1;
          info.view.state = SF_S;
          info.view.presence = (view.presence | self) & ~(owner_lost ? owner_bit : '0);
        end
      end
    end else if (takes_unique(req.opcode)) begin
      info.update = (view.state != SF_I) || view.broadcast;
      info.view.state = SF_U;
      info.view.owner = req.rn;
      info.view.presence = self;
    end else if (invalidates_all(req.opcode)) begin
      info.update = (view.state != SF_I);
      info.view.state = SF_I;
      info.view.presence = '0;
    end else if (req.opcode == REQ_CLEAN_SHARED) begin
      info.update = !view.broadcast && (view.state == SF_O);
      info.view.state = SF_S;
    end

    // Lost dirty line
    if (req.opcode == REQ_CLEAN_SHARED) begin
      purge_self = view.presence[req.rn];
    end else if (req.opcode == REQ_CLEAN_UNIQUE) begin
      purge_self = 1'b1;
    end else begin
      purge_self = done.fwded && (read_grant(req.opcode) != RESP_I);
    end
    purge_mask = (info.view.presence & ~self) | (purge_self ? self : '0);
    read_keeps = !action.purge_self && (read_grant(req.opcode) != RESP_I);
    if (action.snp_purge) begin
      info.update = 1'b1;
      if (req_kind(req.opcode) == KIND_READ) begin
        info.view.state = read_keeps ? SF_S : SF_I;
        info.view.presence = read_keeps ? self : '0;
      end else if (req.opcode == REQ_CLEAN_UNIQUE) begin
        info.view.state = SF_U;
        info.view.owner = req.rn;
        info.view.presence = self;
      end else begin
        info.view.state = SF_I;
        info.view.presence = '0;
      end
    end else if (done.err && done.data_dirty && purge_class(req.opcode) &&
                 ((purge_mask != '0) || (view.broadcast && (req.opcode == REQ_CLEAN_SHARED)))) begin
      info.update = 1'b0;
      info.purge = 1'b1;
      info.purge_self = purge_self;
    end
    flow_snooped = info;
  endfunction

  // Targets of the follow-up. R is the reader, which is T for a stash.
  function automatic rn_mask_t purge_targets(input trk_req_t req, input trk_view_t view,
                                             input trk_action_t action);
    rn_t reader;
    reader = ((req_kind(req.opcode) == KIND_STASH) && req.stash_valid) ? req.stash_rn : req.rn;
    if (view.broadcast && (req.opcode == REQ_CLEAN_SHARED)) begin
      purge_targets = '1;
    end else begin
      purge_targets = (view.presence & ~rn_bit(reader)) | (action.purge_self ? rn_bit(reader) : '0);
    end
  endfunction

  // Next step, taken once no snoop, memory access or write data is owed.
  // Results only accumulate, so each branch fires once per flow.
  function automatic trk_step_t flow_next(input trk_req_t req, input trk_view_t view,
                                          input trk_result_t result, input trk_action_t action);
    logic takes_dirty;
    logic write_back;
    logic full_line;
    resp_e resp;
    trk_step_t step;
    step = '0;
    unique case (req_kind(
        req.opcode
    ))
      KIND_READ: begin
        takes_dirty = (req.opcode == REQ_READ_UNIQUE);
        write_back = result.snp_dirty && !result.snp_kept_dirty && !takes_dirty && !result.snp_err;
        resp = (takes_dirty && result.snp_dirty) ? RESP_UD_PD : action.grant_resp;
        if (result.purge_owed && result.acked) begin
          if (!result.purge_done) begin
            step = with_purge(step, result.purge_self);
          end else if (result.snp_dirty && !result.snp_err && !result.mem_write_done) begin
            step = with_mem(step, result.snp_full ? MEM_WRITE_FULL : MEM_WRITE_PTL, RESP_I);
          end
        end else if (result.mem_write_done) begin
        end else if (result.snp_fwded) begin
          if (write_back && result.snp_full) begin
            step = with_mem(step, MEM_WRITE_FULL, RESP_I);
          end
        end else if (result.snp_data && result.snp_full && !result.snp_err) begin
          step = with_dat(step, resp, RESPERR_OK);
          if (write_back) begin
            step = with_mem(step, MEM_WRITE_FULL, RESP_I);
          end
        end else if (result.snp_data || result.snp_err) begin
          // Partial snooped data or a snoop error is never served by DMT. The
          // line is read into the buffer, merged under the snooped bytes, and
          // only then sent and written back. After a failed home read the
          // write-back is partial, which sends the snooped bytes alone because
          // a partial write never carries bytes that came from memory.
          if (!result.mem_read_done) begin
            step = with_mem(step, MEM_READ_HOME, RESP_I);
          end else begin
            step = with_dat(step, resp,
                            (result.snp_err || result.mem_err) ? RESPERR_DERR : RESPERR_OK);
            if (write_back) begin
              step = with_mem(step, result.mem_err ? MEM_WRITE_PTL : MEM_WRITE_FULL, RESP_I);
            end
          end
        end else begin
          step = with_mem(step, MEM_READ_DMT, resp);
        end
      end
      KIND_COPYBACK: begin
        if (!result.mem_write_done && result.wdata_dirty && !result.wdata_err) begin
          step = with_mem(step, (req.opcode == REQ_WRITE_BACK_PTL) ? MEM_WRITE_PTL : MEM_WRITE_FULL,
                          RESP_I);
        end
      end
      KIND_DATALESS: begin
        write_back = result.snp_dirty && !result.snp_err;
        if (result.purge_owed && !result.purge_done) begin
          step = with_purge(step, result.purge_self);
        end else if (write_back && !result.mem_write_done) begin
          step = with_mem(step, result.snp_full ? MEM_WRITE_FULL : MEM_WRITE_PTL, RESP_I);
        end else begin
          step = with_rsp(step, RSP_COMP, action.grant_resp,
                          (result.snp_err || result.mem_err || result.purge_owed) ? RESPERR_NDERR :
                                                                                   action.grant_err);
        end
      end
      KIND_WRITE: begin
        write_back = !action.excl_fail && !result.wdata_err && !result.snp_err;
        full_line = !result.wdata_partial || (result.snp_data && result.snp_full);
        if (write_back && invalidates_all(req.opcode) && snoops_others(req, view) &&
            !result.snp_done) begin
          step = with_snoop(step, write_unique_snoop(req.opcode), 1'b0);
        end else if (write_back && !result.mem_write_done) begin
          step = with_mem(step, full_line ? MEM_WRITE_FULL : MEM_WRITE_PTL, RESP_I);
        end else begin
          step = with_rsp(step, RSP_COMP, RESP_I,
                          (result.wdata_err || result.snp_err || result.mem_err) ? RESPERR_NDERR :
                                                                                    action.grant_err);
        end
      end
      KIND_ATOMIC: step = flow_next_atomic(req, result);
      default: begin
      end
    endcase
    flow_next = step;
  endfunction

  // Stash. A delivered stash snoops its target T first. A pulled StashOnce
  // then runs the read by T, and a WriteUniqueFullStash that is not delivered
  // runs as WriteUniqueFull. The tracker calls these rules in place of the
  // ones above for the stash class.
  function automatic logic stash_snoop(input snp_op_e opcode);
    stash_snoop = (opcode == SNP_STASH_SHARED) || (opcode == SNP_STASH_UNIQUE) ||
        (opcode == SNP_MAKE_INVALID_STASH);
  endfunction

  function automatic logic stash_delivered(input trk_req_t req, input trk_view_t view);
    stash_delivered = req.stash_valid && !view.broadcast;
  endfunction

  function automatic trk_req_t stash_reader(input trk_req_t req);
    stash_reader = req;
    stash_reader.rn = req.stash_rn;
    stash_reader.src_id = req.stash_nid;
    stash_reader.opcode = (req.opcode == REQ_STASH_ONCE_SHARED) ? REQ_READ_SHARED : REQ_READ_UNIQUE;
    stash_reader.excl = 1'b0;
  endfunction

  function automatic trk_req_t stash_writer(input trk_req_t req);
    stash_writer = req;
    stash_writer.opcode = REQ_WRITE_UNIQUE_FULL;
  endfunction

  // Data, DMT returns and forwards of a stash go to T on the home ID
  function automatic trk_req_t stash_route(input trk_req_t req, input id_t id);
    stash_route = req;
    if ((req_kind(req.opcode) == KIND_STASH) && req.stash_valid) begin
      stash_route.src_id = req.stash_nid;
      stash_route.txn_id = txn_t'(id);
    end
  endfunction

  function automatic node_t ack_source(input trk_req_t req);
    if ((req_kind(req.opcode) == KIND_STASH) && req.stash_valid) begin
      ack_source = req.stash_nid;
    end else begin
      ack_source = req.src_id;
    end
  endfunction

  // The Comp of a pulled WriteUniqueFullStash waits for T's CompAck, so the
  // CompAck is a decision point and never the last thing owed.
  function automatic logic comp_after_ack(input trk_req_t req);
    comp_after_ack = (req.opcode == REQ_WRITE_UNIQUE_FULL_STASH);
  endfunction

  // Opcode classes an entry keeps from allocation
  function automatic trk_flags_t trk_flags(input trk_req_t req);
    trk_flags.atomic = (req_kind(req.opcode) == KIND_ATOMIC);
    trk_flags.copyback = (wdata_opcode(req.opcode) == DAT_COPY_BACK_WR_DATA);
    trk_flags.stash_ack = (req_kind(req.opcode) == KIND_STASH) && req.stash_valid;
    trk_flags.comp_after_ack = comp_after_ack(req);
  endfunction

  function automatic trk_step_t flow_start_stash(input trk_req_t req, input trk_view_t view,
                                                 input logic monitor_pass);
    trk_req_t reader;
    trk_step_t step;
    reader = stash_reader(req);
    step = '0;
    if (req.opcode == REQ_WRITE_UNIQUE_FULL_STASH) begin
      if (stash_delivered(req, view)) begin
        step = with_rsp(step, RSP_DBID_RESP, RESP_I, RESPERR_OK);
        step.owed.wdata = 1'b1;
      end else begin
        step = flow_start(stash_writer(req), view, monitor_pass);
      end
    end else if (stash_delivered(req, view) && !view.presence[req.stash_rn]) begin
      step.action.grant_resp = read_grant(reader.opcode);
      step = with_snoop(step, (req.opcode == REQ_STASH_ONCE_SHARED) ? SNP_STASH_SHARED :
                                                                       SNP_STASH_UNIQUE, 1'b0);
    end else begin
      step = with_rsp(step, RSP_COMP, RESP_I, RESPERR_OK);
    end
    flow_start_stash = step;
  endfunction

  function automatic trk_view_t flow_start_view_stash(input trk_req_t req, input trk_view_t view,
                                                      input trk_step_t step);
    if ((req.opcode == REQ_WRITE_UNIQUE_FULL_STASH) && !stash_delivered(req, view)) begin
      flow_start_view_stash = flow_start_view(stash_writer(req), view, step);
    end else begin
      flow_start_view_stash = view;
    end
  endfunction

  // T's answer to the stash snoop. A declined StashOnce narrows the entry back
  // to the old one, and a WriteUniqueFullStash leaves T alone or nobody.
  function automatic trk_snooped_t flow_snooped_stash(input trk_req_t req, input trk_view_t view,
                                                      input trk_action_t action,
                                                      input snp_done_t done);
    trk_snooped_t info;
    if (stash_snoop(action.snp_opcode)) begin
      info = '0;
      info.view = view;
      info.err = done.err;
      info.stash = 1'b1;
      info.pulled = done.data_pull;
      if (req.opcode == REQ_WRITE_UNIQUE_FULL_STASH) begin
        info.update = 1'b1;
        if (done.data_pull) begin
          info.view.state = SF_U;
          info.view.owner = req.stash_rn;
          info.view.presence = rn_bit(req.stash_rn);
        end else begin
          info.view.state = SF_I;
          info.view.presence = '0;
        end
      end else begin
        info.update = !done.data_pull;
      end
    end else if (req.opcode == REQ_WRITE_UNIQUE_FULL_STASH) begin
      info = flow_snooped(stash_writer(req), view, action, done);
    end else begin
      info = flow_snooped(stash_reader(req), view, action, done);
    end
    flow_snooped_stash = info;
  endfunction

  // A WriteUniqueFullStash snoops once R's data is in. A StashOnce answers R
  // once T has answered, together with the first step of the read by T, and
  // the read goes on from its own snoop results.
  function automatic trk_step_t flow_next_stash(input trk_req_t req, input trk_view_t view,
                                                input trk_result_t result,
                                                input trk_action_t action);
    resperr_e err;
    trk_step_t step;
    err = (result.snp_err || result.mem_err) ? RESPERR_NDERR : RESPERR_OK;
    step = '0;
    if (req.opcode == REQ_WRITE_UNIQUE_FULL_STASH) begin
      if (!stash_delivered(req, view)) begin
        step = flow_next(stash_writer(req), view, result, action);
      end else if (!result.stash_done) begin
        if (result.wdata_err) begin
          step = with_rsp(step, RSP_COMP, RESP_I, RESPERR_NDERR);
          step = with_update(step);
        end else begin
          step = with_snoop(step, SNP_MAKE_INVALID_STASH, 1'b0);
        end
      end else if (result.stash_pulled) begin
        if (!result.acked) begin
          step = with_dat(step, RESP_UD_PD, RESPERR_OK);
          step.owed.ack = 1'b1;
        end else begin
          step = with_rsp(step, RSP_COMP, RESP_I, err);
        end
      end else if (!result.snp_err && !result.mem_write_done) begin
        step = with_mem(step, MEM_WRITE_FULL, RESP_I);
      end else begin
        step = with_rsp(step, RSP_COMP, RESP_I, err);
      end
    end else if (result.stash_done && !result.snp_done) begin
      if (result.stash_pulled) begin
        step = flow_start(stash_reader(req), view, 1'b0);
      end
      step = with_rsp(step, RSP_COMP, RESP_I, err);
    end else if (result.stash_done) begin
      step = flow_next(stash_reader(req), view, result, action);
    end
    flow_next_stash = step;
  endfunction

  // Stash snoop job. T gets the stash snoop ahead of the others, and a pulled
  // StashOnceUnique snoops every holder but T, R included.
  function automatic snp_job_t stash_job(input snp_job_t job, input trk_req_t req,
                                         input trk_view_t view, input trk_action_t action);
    stash_job = job;
    if ((req_kind(req.opcode) == KIND_STASH) && stash_delivered(req, view)) begin
      if (stash_snoop(action.snp_opcode)) begin
        stash_job.stash_valid = 1'b1;
        stash_job.stash_rn = req.stash_rn;
        stash_job.stash_opcode = action.snp_opcode;
        stash_job.targets = rn_bit(req.stash_rn);
        if (action.snp_opcode == SNP_MAKE_INVALID_STASH) begin
          stash_job.opcode = SNP_MAKE_INVALID;
          stash_job.targets = stash_job.targets | (view.presence & ~rn_bit(req.rn));
        end
      end else if (!action.snp_fwd) begin
        stash_job.targets = view.presence & ~rn_bit(req.stash_rn);
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage

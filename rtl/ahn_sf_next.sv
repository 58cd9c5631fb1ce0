// New filter entry for the S4 write: lookup write, tracker update or clear
module ahn_sf_next
  import ahn_pkg::*;
  import ahn_sf_pkg::*;
(
    input  sf_kind_e  i_kind,
    input  sf_req_t   i_req,
    input  logic      i_hit,
    input  sf_entry_t i_old,
    input  sf_count_t i_old_count,
    input  sf_count_t i_update_count,
    output sf_entry_t o_entry,
    output sf_count_t o_count
);

  typedef enum logic [2:0] {
    PRESENCE_ONLY_R,
    PRESENCE_ADD_R,
    PRESENCE_DROP_R,
    PRESENCE_SAME,
    PRESENCE_NONE
  } presence_e;

  sf_entry_t old;
  rn_mask_t requester;
  rn_mask_t others;
  logic owned;
  logic owned_by_requester;
  logic other_owner;
  sf_state_e state;
  rn_t owner;
  presence_e presence;
  req_op_e rule_opcode;
  sf_entry_t lookup_entry;
  sf_count_t lookup_count;

  // A miss looks like an Invalid entry of the requested line
  always_comb begin
    if (i_hit) begin
      old = i_old;
    end else begin
      old = '0;
      old.tag = line_tag(i_req.line);
    end
  end

  assign requester = rn_mask_t'(1) << i_req.rn;
  assign others = old.presence & ~requester;
  assign owned = (old.state == SF_O) || (old.state == SF_U);
  assign owned_by_requester = owned && (old.owner == i_req.rn);
  assign other_owner = owned && (old.owner != i_req.rn);

  // A stash is written as a read by its target, which the lookup carries in
  // rn. A StashOnce to a target that is already recorded keeps its opcode,
  // which leaves the entry as it was.
  always_comb begin
    rule_opcode = i_req.opcode;
    unique case (i_req.opcode)
      REQ_STASH_ONCE_SHARED: begin
        if (!old.presence[i_req.rn]) begin
          rule_opcode = REQ_READ_SHARED;
        end
      end
      REQ_STASH_ONCE_UNIQUE: begin
        if (!old.presence[i_req.rn]) begin
          rule_opcode = REQ_READ_UNIQUE;
        end
      end
      REQ_WRITE_UNIQUE_FULL_STASH: rule_opcode = REQ_READ_UNIQUE;
      default: begin
      end
    endcase
  end

  // Lookup write
  always_comb begin
    state = old.state;
    owner = old.owner;
    presence = PRESENCE_SAME;

    unique case (rule_opcode)
      REQ_READ_CLEAN, REQ_READ_NOT_SHARED_DIRTY, REQ_READ_SHARED: begin
        if ((old.state == SF_I) || (others == '0)) begin
          state = SF_U;
          owner = i_req.rn;
          presence = PRESENCE_ONLY_R;
        end else if (other_owner) begin
          state = SF_O;
          presence = PRESENCE_ADD_R;
        end else begin
          state = SF_S;
          presence = PRESENCE_ADD_R;
        end
      end

      REQ_READ_UNIQUE: begin
        state = SF_U;
        owner = i_req.rn;
        if ((old.state == SF_I) || (others == '0)) begin
          presence = PRESENCE_ONLY_R;
        end else begin
          presence = PRESENCE_ADD_R;
        end
      end

      // A CleanUnique allocates too, so that a requester whose copy was
      // back-invalidated before the lookup is still recorded when it takes UCE.
      // The exclusive form never gets here.
      REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE: begin
        state = SF_U;
        owner = i_req.rn;
        presence = PRESENCE_ADD_R;
      end

      // An owner that gives up its copy leaves the others sharing, O or U alike
      REQ_EVICT, REQ_WRITE_BACK_FULL, REQ_WRITE_BACK_PTL: begin
        presence = PRESENCE_DROP_R;
        if (others == '0) begin
          state = SF_I;
        end else if (owned_by_requester) begin
          state = SF_S;
        end
      end

      REQ_WRITE_CLEAN_FULL: begin
        if ((old.state == SF_O) && owned_by_requester) begin
          state = SF_S;
        end
      end

      default: begin
      end
    endcase

    if (state == SF_I) begin
      presence = PRESENCE_NONE;
    end
  end

  always_comb begin
    lookup_entry.tag   = old.tag;
    lookup_entry.state = state;
    lookup_entry.owner = owner;
    unique case (presence)
      PRESENCE_ONLY_R: begin
        lookup_entry.presence = requester;
        lookup_count = SF_COUNT_W'(1);
      end
      PRESENCE_ADD_R: begin
        lookup_entry.presence = old.presence | requester;
        lookup_count = i_old_count + SF_COUNT_W'(!old.presence[i_req.rn]);
      end
      PRESENCE_DROP_R: begin
        lookup_entry.presence = others;
        lookup_count = i_old_count - SF_COUNT_W'(old.presence[i_req.rn]);
      end
      PRESENCE_SAME: begin
        lookup_entry.presence = old.presence;
        lookup_count = i_old_count;
      end
      default: begin
        lookup_entry = '0;
        lookup_count = '0;
      end
    endcase
  end

  // Pick by operation; state I always leaves an all-zero entry
  always_comb begin
    o_entry = '0;
    o_count = '0;
    unique case (i_kind)
      SF_KIND_LOOKUP: begin
        o_entry = lookup_entry;
        o_count = lookup_count;
      end
      SF_KIND_UPDATE: begin
        if (i_req.upd_state != SF_I) begin
          o_entry.tag = old.tag;
          o_entry.state = i_req.upd_state;
          o_entry.owner = i_req.upd_owner;
          o_entry.presence = i_req.upd_presence;
          o_count = i_update_count;
        end
      end
      default: begin
      end
    endcase
  end

  logic unused_request;
  assign unused_request = ^{i_req.op, i_req.id, i_req.part_id, i_req.below_min, i_req.excl,
                            i_req.stash, i_req.upd_record};

endmodule

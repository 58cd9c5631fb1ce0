// Reference model of the snoop filter array for the unit testbench
package sf_model_pkg;

  import ahn_pkg::*;

  localparam int unsigned WAYS = 16;
  localparam int unsigned POISON_ENTRIES = 4;

  // Hamming code of the filter word, written from its definition: data bit i
  // at the i-th position that is not a power of two, check bit k at position
  // 2**k, and an overall parity bit above them.
  class sf_code;
    static function int position_of(int data_bit);
      int seen = 0;
      for (int position = 1; position < 128; position++) begin
        if ((position & (position - 1)) != 0) begin
          if (seen == data_bit) return position;
          seen++;
        end
      end
      return -1;
    endfunction

    static function logic [7:0] check_bits(logic [68:0] data);
      int syndrome = 0;
      logic [7:0] check;
      for (int index = 0; index < 69; index++) begin
        if (data[index]) syndrome ^= position_of(index);
      end
      check[6:0] = 7'(syndrome);
      check[7]   = ^{check[6:0], data};
      return check;
    endfunction

    static function logic [77:0] encode(logic [68:0] data);
      return {1'b0, check_bits(data), data};
    endfunction

    // Returns 0 clean, 1 corrected, 2 uncorrectable; data is corrected in place
    static function int decode(logic [77:0] word, output logic [68:0] data);
      int syndrome = 0;
      int parity;
      data = word[68:0];
      for (int index = 0; index < 69; index++) begin
        if (word[index]) syndrome ^= position_of(index);
      end
      for (int check = 0; check < 7; check++) begin
        if (word[69+check]) syndrome ^= (1 << check);
      end
      parity = ^word[76:0];
      if ((syndrome == 0) && (parity == 0)) return 0;
      if (parity == 0) return 2;
      if (syndrome > 76) return 2;
      for (int index = 0; index < 69; index++) begin
        if (position_of(index) == syndrome) data[index] = ~data[index];
      end
      return 1;
    endfunction
  endclass

  typedef struct {
    sf_tag_t   tag;
    sf_state_e state;
    rn_t       owner;
    rn_mask_t  presence;
  } entry_t;

  class sf_model;
    entry_t lines[int][$];
    int bad_ways[int];
    int poison_used;
    bit overflow;

    // Damage planted by the testbench, seen by the next operation on the set
    bit pending_double[int];
    int pending_double_way[int];
    bit pending_single[int];

    function void reset();
      lines.delete();
      bad_ways.delete();
      pending_double.delete();
      pending_double_way.delete();
      pending_single.delete();
      poison_used = 0;
      overflow = 0;
    endfunction

    static function int count_bits(rn_mask_t mask);
      return $countones(mask);
    endfunction

    function int capacity(int set);
      return WAYS - (bad_ways.exists(set) ? bad_ways[set] : 0);
    endfunction

    function bit poisoned(int set);
      return bad_ways.exists(set) && (bad_ways[set] > 0);
    endfunction

    function int find(int set, sf_tag_t tag);
      if (!lines.exists(set)) return -1;
      foreach (lines[set][index]) begin
        if (lines[set][index].tag == tag) return index;
      end
      return -1;
    endfunction

    // Filter writes made by a lookup, one rule per row of the flow table.
    // The old entry of a miss is Invalid. Returns 0 when nothing is written.
    static function bit lookup_write(req_op_e opcode, rn_t requester, entry_t old,
                                     output entry_t result);
      rn_mask_t me;
      rn_mask_t rest;
      bit has_other_owner;
      bit i_am_owner;
      me = rn_mask_t'(1) << requester;
      rest = old.presence & ~me;
      has_other_owner = ((old.state == SF_O) || (old.state == SF_U)) && (old.owner != requester);
      i_am_owner = ((old.state == SF_O) || (old.state == SF_U)) && (old.owner == requester);
      result = old;
      case (opcode)
        REQ_READ_SHARED, REQ_READ_CLEAN, REQ_READ_NOT_SHARED_DIRTY: begin
          if (old.state == SF_I || rest == 0) begin
            result.state = SF_U;
            result.owner = requester;
            result.presence = me;
          end else if (has_other_owner) begin
            result.state = SF_O;
            result.presence = old.presence | me;
          end else begin
            result.state = SF_S;
            result.presence = old.presence | me;
          end
          return 1;
        end
        REQ_READ_UNIQUE: begin
          result.state = SF_U;
          result.owner = requester;
          result.presence = (old.state == SF_I || rest == 0) ? me : (old.presence | me);
          return 1;
        end
        REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE: begin
          result.state = SF_U;
          result.owner = requester;
          result.presence = old.presence | me;
          return 1;
        end
        REQ_EVICT, REQ_WRITE_BACK_FULL, REQ_WRITE_BACK_PTL: begin
          if (old.state == SF_I) return 0;
          result.presence = rest;
          if (rest == 0) result.state = SF_I;
          else if (i_am_owner) result.state = SF_S;
          return 1;
        end
        REQ_WRITE_CLEAN_FULL: begin
          if (old.state == SF_I) return 0;
          if (old.state == SF_O && old.owner == requester) result.state = SF_S;
          return 1;
        end
        default: return 0;
      endcase
    endfunction

    static function bit allocates(req_op_e opcode);
      return opcode inside {REQ_READ_SHARED, REQ_READ_CLEAN, REQ_READ_NOT_SHARED_DIRTY, REQ_READ_UNIQUE,
                            REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE};
    endfunction

    // Damage seen by the operation now being serialized on this set
    function string take_damage(int set, bit err_valid, err_event_t err, bit corrected);
      string problem = "";
      if (pending_double.exists(set)) begin
        int way = pending_double_way[set];
        err_code_e code;
        poison_used++;
        code = (poison_used > POISON_ENTRIES) ? ERR_SF_POISON_FULL : ERR_SF_UNCORRECTABLE;
        if (poison_used > POISON_ENTRIES) overflow = 1;
        if (!err_valid || err.code != code || err.addr[21:10] != sf_set_t'(set) || err.addr[3:0] != sf_way_t'(way)) begin
          problem = $sformatf(
              "expected error %s set %0d way %0d, seen valid %0d code %s addr %h",
              code.name(),
              set,
              way,
              err_valid,
              err.code.name(),
              err.addr
          );
        end
        bad_ways[set] = (bad_ways.exists(set) ? bad_ways[set] : 0) + 1;
        pending_double.delete(set);
        pending_double_way.delete(set);
      end else if (err_valid) begin
        problem = $sformatf("unexpected error event %s addr %h", err.code.name(), err.addr);
      end
      if (pending_single.exists(set)) begin
        if (!corrected) problem = {problem, " expected a corrected pulse"};
        pending_single.delete(set);
      end else if (corrected) begin
        problem = {problem, " unexpected corrected pulse"};
      end
      return problem;
    endfunction

    // The line in a damaged way is lost from the model at once
    function void plant_double(int set, int way, sf_tag_t tag, bit holds_line);
      pending_double[set] = 1;
      pending_double_way[set] = way;
      if (holds_line) begin
        int index = find(set, tag);
        if (index >= 0) lines[set].delete(index);
      end
    endfunction

    function void plant_single(int set);
      pending_single[set] = 1;
    endfunction

    function void clear_way(int set);
      bad_ways[set]--;
      poison_used--;
    endfunction

    // Lookup at its serialization point. The victim, if any, is checked
    // against the model's minimum-count lines.
    function string lookup(sf_req_t req, sf_rsp_t rsp, bit victim_valid, victim_t victim);
      int set = int'(line_set(req.line));
      sf_tag_t tag = line_tag(req.line);
      int index = find(set, tag);
      bit hit = (index >= 0);
      entry_t old;
      entry_t result;
      bit broadcast;
      bit writes;
      string problem = "";

      old = '{tag: tag, state: SF_I, owner: 0, presence: 0};
      if (hit) old = lines[set][index];
      broadcast = overflow || (!hit && poisoned(set));

      if (rsp.op != SF_OP_LOOKUP || rsp.hit != hit || rsp.broadcast != broadcast || rsp.dropped
          || (hit && (rsp.state != old.state || rsp.owner != old.owner || rsp.presence != old.presence))
          || (!hit && (rsp.state != SF_I || rsp.presence != 0))) begin
        return $sformatf(
            "lookup %s rn %0d line %h: expected hit %0d state %s owner %0d presence %h broadcast %0d, seen hit %0d state %s owner %0d presence %h broadcast %0d dropped %0d",
            req.opcode.name(),
            req.rn,
            req.line,
            hit,
            old.state.name(),
            old.owner,
            old.presence,
            broadcast,
            rsp.hit,
            rsp.state.name(),
            rsp.owner,
            rsp.presence,
            rsp.broadcast,
            rsp.dropped
        );
      end

      if (broadcast) begin
        if (victim_valid) problem = "victim on a broadcast lookup";
        return problem;
      end

      writes = lookup_write(req.opcode, req.rn, old, result);
      if (!hit && !allocates(req.opcode)) writes = 0;

      if (hit) begin
        if (victim_valid) return "victim on a hit";
        if (writes) begin
          if (result.state == SF_I) lines[set].delete(index);
          else lines[set][index] = result;
        end
        return "";
      end

      if (!writes) begin
        if (victim_valid) problem = "victim on a miss that does not allocate";
        return problem;
      end

      return place(set, result, req.line, victim_valid, victim);
    endfunction

    // A new entry written into a set, taking a free way or evicting the line
    // with the fewest sharers
    function string place(int set, entry_t result, line_t line, bit victim_valid, victim_t victim);
      if (!lines.exists(set)) lines[set] = {};
      if (lines[set].size() < capacity(set)) begin
        if (victim_valid)
          return $sformatf("victim line %h while set %0d has a free way", victim.line, set);
      end else begin
        int fewest = NUM_RN + 1;
        int chosen = -1;
        if (!victim_valid) return $sformatf("no victim from full set %0d", set);
        foreach (lines[set][way]) begin
          if (count_bits(lines[set][way].presence) < fewest)
            fewest = count_bits(lines[set][way].presence);
        end
        foreach (lines[set][way]) begin
          if (lines[set][way].tag == line_tag(victim.line)) chosen = way;
        end
        if (chosen < 0) return $sformatf("victim line %h is not in set %0d", victim.line, set);
        if (line_set(
                victim.line
            ) != sf_set_t'(set) || line_slice(
                victim.line
            ) != line_slice(
                line
            ))
          return $sformatf("victim line %h has the wrong set or slice", victim.line);
        if (count_bits(lines[set][chosen].presence) != fewest)
          return $sformatf(
              "victim has %0d sharers, fewest in set is %0d",
              count_bits(
                  lines[set][chosen].presence
              ),
              fewest
          );
        if (victim.state != lines[set][chosen].state || victim.owner != lines[set][chosen].owner
            || victim.presence != lines[set][chosen].presence)
          return $sformatf(
              "victim record %s/%0d/%h differs from model %s/%0d/%h",
              victim.state.name(),
              victim.owner,
              victim.presence,
              lines[set][chosen].state.name(),
              lines[set][chosen].owner,
              lines[set][chosen].presence
          );
        lines[set].delete(chosen);
      end
      lines[set].push_back(result);
      return "";
    endfunction

    // An update that misses normally finds its line evicted and is dropped.
    // An update marked as following a broadcast lookup records its holders
    // instead, poisoned set or not, unless the table has overflowed. It parks
    // or is retried when that needs a victim while no slot is free.
    function string update(sf_req_t req, sf_rsp_t rsp, bit victim_valid, victim_t victim);
      int set = int'(line_set(req.line));
      sf_tag_t tag = line_tag(req.line);
      int index = find(set, tag);
      bit records;
      records = (index < 0) && req.upd_record && (req.upd_state != SF_I) && !overflow && (capacity(set) > 0);
      if (rsp.op != SF_OP_UPDATE || rsp.hit != (index >= 0) || rsp.dropped != ((index < 0) && !records)
          || (rsp.retry && !records)) begin
        return $sformatf(
            "update line %h marked %0d: expected hit %0d dropped %0d, seen op %s hit %0d dropped %0d retry %0d",
            req.line,
            req.upd_record,
            index >= 0,
            (index < 0) && !records,
            rsp.op.name(),
            rsp.hit,
            rsp.dropped,
            rsp.retry
        );
      end
      if (records) begin
        entry_t result;
        if (rsp.retry) begin
          if (victim_valid) return "victim on a retried update";
          if (!lines.exists(set) || lines[set].size() < capacity(set))
            return $sformatf("update of line %h retried while set %0d has a free way", req.line, set);
          return "";
        end
        result = '{tag: tag, state: req.upd_state, owner: req.upd_owner, presence: req.upd_presence};
        return place(set, result, req.line, victim_valid, victim);
      end
      if (victim_valid) return "victim on an update that does not allocate";
      if (index >= 0) begin
        if (rsp.state != lines[set][index].state || rsp.presence != lines[set][index].presence)
          return $sformatf(
              "update line %h: old entry %s/%h, seen %s/%h",
              req.line,
              lines[set][index].state.name(),
              lines[set][index].presence,
              rsp.state.name(),
              rsp.presence
          );
        if (req.upd_state == SF_I) begin
          lines[set].delete(index);
        end else begin
          lines[set][index].state = req.upd_state;
          lines[set][index].owner = req.upd_owner;
          lines[set][index].presence = req.upd_presence;
        end
      end
      return "";
    endfunction
  endclass

endpackage

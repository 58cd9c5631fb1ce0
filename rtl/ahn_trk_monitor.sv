// Exclusive monitors, one line address per requester. They are read and
// changed when a request's lookup result arrives, which is where requests to
// one line are serialized.
module ahn_trk_monitor
  import ahn_pkg::*;
(
    input  logic    i_clk,
    input  logic    i_rst_n,
    input  logic    i_valid,
    input  rn_t     i_rn,
    input  line_t   i_line,
    input  req_op_e i_opcode,
    input  logic    i_excl,
    input  logic    i_held,
    output logic    o_pass
);

  logic [NUM_RN-1:0] valid_r;
  line_t [NUM_RN-1:0] line_r;

  logic [NUM_RN-1:0] match;
  logic excl_load;
  logic excl_store;
  logic success;
  logic clear_others;

  always_comb begin
    for (int i = 0; i < NUM_RN; i++) begin
      match[i] = valid_r[i] && (line_r[i] == i_line);
    end
  end

  // An exclusive CleanUnique also needs the filter to record the requester,
  // because the filter made no entry for it on a miss.
  assign o_pass = match[i_rn] && (i_held || (i_opcode != REQ_CLEAN_UNIQUE));

  // Request classes
  // A non-snooped exclusive read sets the monitor too, or a WriteNoSnp with
  // Excl could never succeed.
  assign excl_load = i_excl && ((i_opcode == REQ_READ_SHARED) || (i_opcode == REQ_READ_CLEAN) ||
                                (i_opcode == REQ_READ_NOT_SHARED_DIRTY) ||
                                (i_opcode == REQ_READ_NO_SNP));
  assign excl_store = i_excl && ((i_opcode == REQ_CLEAN_UNIQUE) ||
                                 (i_opcode == REQ_WRITE_NO_SNP_FULL) ||
                                 (i_opcode == REQ_WRITE_NO_SNP_PTL));
  assign success = excl_store && o_pass;

  always_comb begin
    unique case (i_opcode)
      REQ_READ_UNIQUE,
      REQ_MAKE_UNIQUE,
      REQ_MAKE_INVALID,
      REQ_WRITE_UNIQUE_FULL,
      REQ_WRITE_UNIQUE_PTL,
      REQ_WRITE_UNIQUE_FULL_STASH:
      clear_others = 1'b1;
      REQ_CLEAN_UNIQUE, REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL:
      clear_others = !i_excl || success;
      default: clear_others = (req_kind(i_opcode) == KIND_ATOMIC);
    endcase
  end

  // Update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (i_valid) begin
      for (int i = 0; i < NUM_RN; i++) begin
        if (rn_t'(i) == i_rn) begin
          if (excl_load) begin
            valid_r[i] <= 1'b1;
          end else if (success) begin
            valid_r[i] <= 1'b0;
          end
        end else if (clear_others && match[i]) begin
          valid_r[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && excl_load) begin
      line_r[i_rn] <= i_line;
    end
  end

`ifndef SYNTHESIS
  function automatic logic [NUM_RN-1:0] holders_of(input line_t line);
    for (int i = 0; i < NUM_RN; i++) begin
      holders_of[i] = valid_r[i] && (line_r[i] == line);
    end
  endfunction

  a_load_sets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_valid && excl_load) |=> valid_r[$past(
      i_rn
  )] && (line_r[$past(
      i_rn
  )] == $past(
      i_line
  )));
  a_success_clears_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_valid && success) |=> holders_of(
      $past(i_line)
  ) == '0);
`endif

endmodule

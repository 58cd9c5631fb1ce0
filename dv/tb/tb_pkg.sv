// Top-level testbench models, checkers and the reference model interface
package tb_pkg;
  import ahn_pkg::*;

  // Straps of the slice under test
  localparam node_t HOME_NID = 8'h80;
  localparam node_t SN_NID = 8'h90;
  localparam node_t RN_BASE = 8'h20;
  localparam logic [SLICE_W-1:0] SLICE_ID = 4'h5;
  localparam node_t STRAY_NID = 8'h70;

  // Cycles from a change of the reset input to the logic inside the slice
  localparam int RESET_LATENCY = RESET_STAGES;

  // Requester cache states
  localparam int ST_I = 0;
  localparam int ST_UC = 1;
  localparam int ST_UD = 2;
  localparam int ST_SC = 3;
  localparam int ST_SD = 4;
  localparam int ST_UDP = 5;
  localparam int ST_UCE = 6;

  // Home-side channels
  localparam int CH_REQ = 0;
  localparam int CH_RSP = 1;
  localparam int CH_SNP = 2;
  localparam int CH_DAT = 3;

  typedef logic [511:0] line_data_t;

  // Reference model
  import "DPI-C" function void cm_setup(int home_nid, int sn_nid, int rn_base, int slice, int pattern_seed);
  import "DPI-C" function void cm_reset();
  import "DPI-C" function string cm_error();
  import "DPI-C" function longint cm_checks();
  import "DPI-C" function void cm_mem_pattern(longint line, output bit [255:0] d0, output bit [255:0] d1);
  import "DPI-C" function longint cm_starvation_worst(int cls);
  import "DPI-C" function int cm_shared_upper(input bit [127:0] mins);
  import "DPI-C" function longint cm_starvation_count(int cls);
  import "DPI-C" function void cm_starvation_clear();
  import "DPI-C" function longint cm_retry_overflows();
  import "DPI-C" function int cm_rxreq(int src, int txn, int opcode, int size, longint addr, int qos,
                                      int part, int allow_retry, int pcrd_type, int excl);
  import "DPI-C" function int cm_rxrsp(int src, int txn, int opcode, int resp_err, int resp,
                                      int fwd_state, int dbid);
  import "DPI-C" function int cm_rxdat(int src, int txn, int opcode, int resp_err, int resp,
                                      int fwd_state, int dbid, int data_id, bit [31:0] be,
                                      bit [255:0] data);
  import "DPI-C" function int cm_txreq(int tgt, int txn, int opcode, longint addr, int return_nid,
                                      int return_txn, int return_resp, output int e_return_nid,
                                      output int e_return_txn, output int e_return_resp);
  import "DPI-C" function int cm_txrsp(int tgt, int txn, int opcode, int resp_err, int resp,
                                      int dbid, int pcrd_type, int part, output int e_opcode,
                                      output int e_resp_err, output int e_resp, output int e_dbid,
                                      output int e_pcrd, output int e_part);
  import "DPI-C" function int cm_txsnp(int tgt, int txn, int opcode, longint line, int fwd_nid,
                                      int fwd_txn, output int e_opcode, output int e_fwd_nid,
                                      output int e_fwd_txn);
  import "DPI-C" function int cm_txsnp_ret_to_src(int txn, int opcode, int ret_to_src);
  import "DPI-C" function int cm_txdat(int tgt, int txn, int opcode, int resp_err, int resp,
                                      int dbid, int data_id, int home_nid, bit [31:0] be,
                                      bit [255:0] data, output int e_opcode, output int e_resp_err,
                                      output int e_resp, output int e_dbid, output int e_home_nid,
                                      output bit [31:0] e_be, output bit [255:0] e_data);
  import "DPI-C" function int cm_rn_state(int rn, longint line, int state, longint mask);
  import "DPI-C" function int cm_rn_store(int rn, longint line, bit [255:0] d0, bit [255:0] d1,
                                         longint mask);
  import "DPI-C" function int cm_rn_read(int rn, int txn, output int e_resp, output int e_err0,
                                        output int e_err1, output bit [255:0] e_d0, output bit [255:0] e_d1);
  import "DPI-C" function int cm_sub_dmt_error(int id, int data_id);
  import "DPI-C" function void cm_axi_build(int on);
  import "DPI-C" function int cm_axi_ar(int arid, longint addr, output int e_qos);
  import "DPI-C" function int cm_axi_r(longint line, int beat, int error);
  import "DPI-C" function int cm_axi_aw(int awid, longint addr, output int e_qos);
  import "DPI-C" function int cm_axi_w(longint line, int beat, bit [255:0] data, output bit [31:0] e_strb,
                                      output bit [255:0] e_data);
  import "DPI-C" function int cm_axi_b(longint line, int error);
  import "DPI-C" function int cm_quiet();
  import "DPI-C" function int cm_txn_qos(int id);
  import "DPI-C" function int cm_txn_part(int id);
  import "DPI-C" function void cm_log_clear();
  import "DPI-C" function int cm_log_view(output int code, output int unit, output int src, output longint addr,
                                         output int txn, output int overflow);
  import "DPI-C" function int cm_log_status();
  import "DPI-C" function int cm_checkpoint();
  import "DPI-C" function int cm_rn_forwarded(int rn, longint line);
  import "DPI-C" function int cm_sf_lines();
  import "DPI-C" function int cm_sf_line(int i, output longint line, output int holders, output int sf_state,
                                        output int sf_owner, output int sf_pres);
  import "DPI-C" function void cm_set_built(int op, int built);
  import "DPI-C" function int cm_built(int op);
  import "DPI-C" function longint cm_monitor(int rn);
  import "DPI-C" function int cm_rn_sent(int rn, longint line);
  import "DPI-C" function void cm_rxreq_stash(int src, int txn, int valid, int nid);
  import "DPI-C" function void cm_rxrsp_pull(int pull);
  import "DPI-C" function longint cm_unexpected_dat();
  import "DPI-C" function longint cm_error_count(int kind, int op);
  import "DPI-C" function longint cm_followups();
  import "DPI-C" function longint cm_bcast_hits();
  import "DPI-C" function longint cm_lost_rereads();
  import "DPI-C" function longint cm_excl_count(int failed);
  import "DPI-C" function int cm_sf_poison(int set, int way, longint line);
  import "DPI-C" function int cm_sf_poison_clear(int set);
  import "DPI-C" function int cm_sf_reinit();
  import "DPI-C" function int cm_line_active(longint line);
  import "DPI-C" function int cm_rn_stash_read(int rn, int id, output int e_resp, output int e_err0,
                                              output int e_err1, output bit [255:0] e_d0,
                                              output bit [255:0] e_d1);

  // Checks build their message only when they fail, which keeps busy runs fast
  `define TB_CHECK(what, expected, seen) \
    begin \
      if ((expected) != (seen)) \
        tb_ctx::fail($sformatf("%s: expected 0x%0h seen 0x%0h", what, longint'(expected), longint'(seen))); \
      else \
        tb_ctx::checks++; \
    end
  `define TB_CHECK_DATA(what, expected, seen) \
    begin \
      if ((expected) !== (seen)) \
        tb_ctx::fail($sformatf("%s: expected %h seen %h", what, expected, seen)); \
      else \
        tb_ctx::checks++; \
    end
  `define TB_ASSERT(what, cond) \
    begin \
      if (!(cond)) tb_ctx::fail(what); \
      else tb_ctx::checks++; \
    end

  // Run context: test name, seed, cycle and the check count
  class tb_ctx;
    static string test = "";
    static int unsigned seed = 1;
    static longint cycle = 0;
    static longint checks = 0;
    static string variant = "MESH";
    static bit trace = 0;

    // Internal probes of the tracker's retire output: the cycle of the last
    // retire of each home ID, for the CompAck budget of the smoke test, and
    // the cycles in which a CompAck retire went out while a scheduled retire
    // waited, which compack_retire must reach
    static longint retire_cycle[int];
    static longint ack_beside_held = 0;

    static function void fail(string msg);
      $fatal(1, "%s: seed %0d cycle %0d: %s", test, seed, cycle, msg);
    endfunction

    static function void model(int status);
      if (status != 0) fail(cm_error());
    endfunction
  endclass

  // Seeded random numbers. Our own generator keeps runs identical across
  // simulator versions and is much faster than randomize().
  class tb_rng;
    static longint unsigned state = 64'h9e3779b97f4a7c15;

    static function void seed(int unsigned s);
      state = 64'h9e3779b97f4a7c15 ^ (longint'(s) * 64'hbf58476d1ce4e5b9);
      if (state == 0) state = 1;
      void'(next());
    endfunction

    static function longint unsigned next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545f4914f6cdd1d;
    endfunction

    static function int unsigned below(int unsigned n);
      if (n == 0) return 0;
      return int'(next() % longint'(n));
    endfunction

    static function int unsigned range(int unsigned lo, int unsigned hi);
      return lo + below(hi - lo + 1);
    endfunction

    static function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction

    static function logic [255:0] data256();
      logic [255:0] d;
      for (int i = 0; i < 4; i++) d[i*64+:64] = next();
      return d;
    endfunction
  endclass

  // Address of line k of the slice: k picks the set and the tag
  function automatic pa_t line_pa(longint unsigned k);
    return (pa_t'(k) << SF_SET_LSB) | (pa_t'(SLICE_ID) << SLICE_LSB);
  endfunction

  function automatic line_t k_line(longint unsigned k);
    return pa_line(line_pa(k));
  endfunction

  function automatic bit is_rn(node_t n);
    return n >= RN_BASE && n < RN_BASE + NUM_RN;
  endfunction

  function automatic string state_name(int s);
    case (s)
      ST_I: return "I";
      ST_UC: return "UC";
      ST_UD: return "UD";
      ST_SC: return "SC";
      ST_SD: return "SD";
      ST_UDP: return "UDP";
      ST_UCE: return "UCE";
      default: return "?";
    endcase
  endfunction

  typedef class tb_mesh;
  typedef class tb_rn;
  typedef class tb_sub;
  typedef class tb_env;

  `include "tb_pins.svh"
  `include "tb_regs.svh"
  `include "tb_traffic.svh"
  `include "tb_mesh.svh"
  `include "tb_retry_check.svh"
  `include "tb_cov.svh"
  `include "tb_rn.svh"
  `include "tb_sub.svh"
  `include "tb_axi_mem.svh"
  `include "tb_sb.svh"
  `include "tb_env.svh"
  `include "tb_tests.svh"

endpackage

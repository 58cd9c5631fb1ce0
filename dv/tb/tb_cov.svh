// Cover events of the testbench models, sampled by tb_cover

// Event kinds, shared with the reference model
localparam int COV_RETIRE = 1;
localparam int COV_BINV = 2;
localparam int COV_MEET = 3;
localparam int COV_STASH_SNOOP = 4;

// Meetings of the Where requests meet table. Rows 1 to 16 are seen by the reference model,
// the others by the testbench.
localparam int MEET_SAME_LINE = 1;
localparam int MEET_SAME_SET = 2;
localparam int MEET_BINV_BEFORE_LOOKUP = 3;
localparam int MEET_OTHER_PARTITION = 4;
localparam int MEET_FOLLOWUP_OWN = 5;
localparam int MEET_FOLLOWUP_LATER = 6;
localparam int MEET_FWD_BEFORE_ACK = 7;
localparam int MEET_ACK_BEFORE_FWD = 8;
localparam int MEET_WRITE_AND_SNOOP_DATA = 9;
localparam int MEET_SNOOP_AND_MEMORY_DATA = 10;
localparam int MEET_ARRIVAL_RETRIED = 11;
localparam int MEET_RETRY_OVERFLOW = 12;
localparam int MEET_STASH_DECLINE_ALL_CLASSES = 13;
localparam int MEET_TWO_EXCLUSIVES = 14;
localparam int MEET_EXCL_AND_WRITE = 15;
localparam int MEET_POISON_CLEAR_LOOKUP = 16;
localparam int MEET_CROSS_INVALIDATING = 20;
localparam int MEET_CROSS_FORWARDING = 21;
localparam int MEET_BINV_COPYBACK = 22;
localparam int MEET_ATOMIC_OWNER_TOGETHER = 23;
localparam int MEET_AXI_READ_SAME_ID = 24;
localparam int MEET_AXI_WRITE_SAME_ID = 25;
localparam int MEET_RXDAT_AXI_R = 26;
localparam int MEET_QUOTA_WRITE_ARRIVAL = 27;
localparam int MEET_TWO_ERRORS = 28;

import "DPI-C" function int cm_cover_pop(output int kind, output int a, output int b, output int c);

class tb_cov;
  typedef struct {
    int kind;
    int a;
    int b;
    int c;
  } event_t;

  static event_t events[$];

  // The previous request on RXREQ
  static longint last_cycle = -10;
  static line_t last_line;
  static int last_rn = -1;
  static bit last_atomic;
  static int last_owner = -1;
  static bit last_held_unique_dirty;

  static function void note(int kind, int a = 0, int b = 0, int c = 0);
    event_t e;
    e.kind = kind;
    e.a = a;
    e.b = b;
    e.c = c;
    events.push_back(e);
  endfunction

  // The target's state and its DataPull
  static function void stash_snoop(snp_op_e opcode, int state, bit pull);
    note(COV_STASH_SNOOP, int'(opcode), state, int'(pull));
  endfunction

  // A snoop that reaches a requester with a copyback of the line outstanding
  static function void copyback_crossed(snp_flit_t f);
    if (f.txn_id >= NUM_REQ_ID) note(COV_MEET, MEET_BINV_COPYBACK);
    else if (f.opcode inside {SNP_SHARED_FWD, SNP_CLEAN_FWD, SNP_ONCE_FWD, SNP_NOT_SHARED_DIRTY_FWD})
      note(COV_MEET, MEET_CROSS_FORWARDING);
    else if (f.opcode inside {SNP_UNIQUE, SNP_CLEAN_INVALID, SNP_MAKE_INVALID})
      note(COV_MEET, MEET_CROSS_INVALIDATING);
  endfunction

  // An atomic and a request of the line's UD holder on consecutive RXREQ cycles, which is as
  // close together as one channel carries them
  static function void rx_req(tb_env env, req_flit_t f);
    int rn;
    line_t line;
    bit atomic;
    int owner = -1;
    bit held;
    if (!is_rn(f.src_id) || f.opcode == REQ_PCRD_RETURN) return;
    rn = int'(f.src_id - RN_BASE);
    line = pa_line(f.addr);
    atomic = req_kind(f.opcode) == KIND_ATOMIC;
    held = env.rn[rn].state(line) == ST_UD;
    if (atomic)
      for (int r = 0; r < NUM_RN; r++)
        if (r != rn && env.rn[r].state(line) == ST_UD) owner = r;
    if (tb_ctx::cycle - last_cycle <= 1 && line == last_line && rn != last_rn &&
        ((last_atomic && rn == last_owner) || (atomic && last_held_unique_dirty)))
      note(COV_MEET, MEET_ATOMIC_OWNER_TOGETHER);
    last_cycle = tb_ctx::cycle;
    last_line = line;
    last_rn = rn;
    last_atomic = atomic;
    last_owner = owner;
    last_held_unique_dirty = held;
  endfunction
endclass

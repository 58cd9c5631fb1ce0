/* Transaction-level reference model of the Angler-HN home, called over DPI */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <stdarg.h>
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Encodings, as in the shared package */
enum {
  REQ_PCRD_RETURN = 0x00, REQ_READ_SHARED = 0x01, REQ_READ_CLEAN = 0x02, REQ_READ_ONCE = 0x03,
  REQ_READ_NO_SNP = 0x04, REQ_READ_UNIQUE = 0x05, REQ_READ_NOT_SHARED_DIRTY = 0x06,
  REQ_CLEAN_SHARED = 0x08, REQ_CLEAN_INVALID = 0x09, REQ_MAKE_INVALID = 0x0a,
  REQ_CLEAN_UNIQUE = 0x0b, REQ_MAKE_UNIQUE = 0x0c, REQ_EVICT = 0x0d,
  REQ_WRITE_CLEAN_FULL = 0x11, REQ_WRITE_UNIQUE_PTL = 0x12, REQ_WRITE_UNIQUE_FULL = 0x13,
  REQ_WRITE_BACK_PTL = 0x14, REQ_WRITE_BACK_FULL = 0x15, REQ_WRITE_NO_SNP_PTL = 0x16,
  REQ_WRITE_NO_SNP_FULL = 0x17, REQ_WRITE_UNIQUE_FULL_STASH = 0x18,
  REQ_STASH_ONCE_UNIQUE = 0x19, REQ_STASH_ONCE_SHARED = 0x1a,
  REQ_ATOMIC_FIRST = 0x20, REQ_ATOMIC_STORE_LAST = 0x27, REQ_ATOMIC_LOAD_LAST = 0x2f,
  REQ_ATOMIC_SWAP = 0x30, REQ_ATOMIC_COMPARE = 0x31
};
enum {
  RSP_SNP_RESP = 0x01, RSP_COMP_ACK = 0x02, RSP_RETRY_ACK = 0x03, RSP_COMP = 0x04,
  RSP_COMP_DBID_RESP = 0x05, RSP_DBID_RESP = 0x06, RSP_PCRD_GRANT = 0x07,
  RSP_READ_RECEIPT = 0x08, RSP_SNP_RESP_FWDED = 0x09
};
enum {
  SNP_SHARED = 0x01, SNP_CLEAN = 0x02, SNP_ONCE = 0x03, SNP_NOT_SHARED_DIRTY = 0x04,
  SNP_UNIQUE = 0x07, SNP_CLEAN_SHARED = 0x08, SNP_CLEAN_INVALID = 0x09, SNP_MAKE_INVALID = 0x0a,
  SNP_MAKE_INVALID_STASH = 0x06, SNP_STASH_UNIQUE = 0x0b, SNP_STASH_SHARED = 0x0c,
  SNP_SHARED_FWD = 0x11, SNP_CLEAN_FWD = 0x12, SNP_ONCE_FWD = 0x13,
  SNP_NOT_SHARED_DIRTY_FWD = 0x14, SNP_UNIQUE_FWD = 0x17
};
enum {
  DAT_SNP_RESP_DATA = 0x1, DAT_COPY_BACK_WR_DATA = 0x2, DAT_NON_COPY_BACK_WR_DATA = 0x3,
  DAT_COMP_DATA = 0x4, DAT_SNP_RESP_DATA_PTL = 0x5, DAT_SNP_RESP_DATA_FWDED = 0x6,
  DAT_WRITE_DATA_CANCEL = 0x7
};
enum { RESP_I = 0, RESP_SC = 1, RESP_UC = 2, RESP_SD = 3, RESP_I_PD = 4, RESP_SC_PD = 5,
       RESP_UD_PD = 6, RESP_SD_PD = 7 };
enum { RESPERR_OK = 0, RESPERR_EXOK = 1, RESPERR_DERR = 2, RESPERR_NDERR = 3 };
enum { SF_I = 0, SF_S = 1, SF_O = 2, SF_U = 3 };

/* Requester cache states */
enum { ST_I = 0, ST_UC, ST_UD, ST_SC, ST_SD, ST_UDP, ST_UCE };
static const char *st_name[] = {"I", "UC", "UD", "SC", "SD", "UDP", "UCE"};
static const char *sf_name[] = {"I", "S", "O", "U"};

#define NUM_RN 32
#define NUM_ID 96
#define NUM_REQ_ID 88
#define NUM_CLASS 4
#define NUM_PART 16
#define RETRY_DEPTH 8
#define SINK_DBID 0xfff
#define FULL_MASK 0xffffffffffffffffULL
#define MAX_EXP 48
#define MAX_REC 128

/* Line record: golden memory, coherent value, filter view, requester states */
typedef struct line_rec {
  uint64_t line;
  uint8_t mem[64];
  uint8_t gold[64];
  uint8_t sf_state, sf_owner;
  uint32_t sf_pres;
  uint32_t lookup_pres;
  uint8_t rn_state[NUM_RN];
  uint64_t rn_mask[NUM_RN];
  int active;
  int unrecorded;         /* its entry was in a poisoned way, so its holders may be unknown */
  int axi_arid;           /* AXI build: ARID of a read seen before its transaction, -1 if none */
  int axi_beats, axi_err;
  int lost_keeper;        /* requester + 1 that the home left a copy with DERR after a lost dirty line */
  struct line_rec *next;
} line_rec;

/* A request that reached the home and is not serialized yet */
typedef struct pend_req {
  int used;
  int rn, src, txn, opcode, size, qos, part, allow_retry, excl, snoop_me;
  uint64_t addr, line;
  long seq;
  int error;      /* malformed: expect an error response */
  int err_stage, err_beats;
  int stash_valid, stash_nid;
} pend_req;

/* One message the home still owes for a transaction */
enum { X_SNP, X_DMT, X_HREAD, X_MEMWR, X_NCB, X_RSP, X_CDATA };
typedef struct exp_msg {
  int kind;
  int tgt;          /* requester index for X_SNP, X_RSP, X_CDATA */
  int opcode, resp, resp_err, beat;
  int fwd;          /* forwarding snoop */
} exp_msg;

/* Flows of the request classes other than reads and copybacks */
enum { FLOW_OTHER, FLOW_CLEAN_UNIQUE, FLOW_CLEAN_UNIQUE_FAIL, FLOW_MAKE_UNIQUE, FLOW_CLEAN_SHARED,
       FLOW_CLEAN_INVALID, FLOW_MAKE_INVALID, FLOW_WRITE_NO_SNP, FLOW_WRITE_UNIQUE_FULL,
       FLOW_WRITE_UNIQUE_PTL, FLOW_ATOMIC };

/* Stash flows: Comp_I alone, a StashOnce waiting for its target's answer, WriteUniqueFullStash.
   A pulled StashOnce continues as a read by the target with no flow of its own. */
enum { FLOW_STASH_ONCE = 32, FLOW_STASH_SNOOP, FLOW_STASH_WRITE };

/* Recorded event of a transaction seen before its requester was known */
enum { EV_SNP, EV_RSP, EV_DAT, EV_HREAD, EV_SUBDAT };
typedef struct rec_ev {
  int kind, src, opcode, resp, fwd_state, resp_err, data_id, fwd_nid, fwd_txn;
  int ret_to_src;         /* snoop: its RetToSrc + 1, or 0 until the flit has been seen */
  uint32_t be;
  uint8_t data[32];
} rec_ev;

typedef struct txn_rec {
  int active, id, binv, bound;
  int start_poisoned;     /* the set had a poisoned way when the first message was sent */
  uint64_t line;
  line_rec *L;
  pend_req req;
  int e_state, e_owner;
  uint32_t e_pres;
  int q;
  int snp_op;
  uint32_t snp_targets, snp_sent, snp_resp, snp_allowed;
  int snp_fwd;
  int resp_code[NUM_RN];
  int resp_state[NUM_RN];
  int resp_fwd_state[NUM_RN];
  int resp_beats[NUM_RN];
  int resp_kind[NUM_RN];    /* 0 none, 1 SnpResp, 2 SnpRespFwded, 3 data, 4 data ptl, 5 data fwded */
  uint8_t snp_data[64];
  uint64_t snp_mask;
  int snp_dirty;
  int snp_err;
  int decided;
  exp_msg exp[MAX_EXP];
  int nexp;
  int owe_compack, owe_cbwd, owe_sub_dbid, owe_sub_comp, owe_hread;
  int cbwd_beats, cbwd_resp;
  uint8_t cbwd_data[64];
  uint64_t cbwd_mask;
  uint8_t wr_data[64];
  uint64_t wr_mask;
  int sub_dbid, wr_issued;
  int hread_beats;
  int r_resp;
  int r_beat_err[2];
  int hread_err;
  int r_from_mem;
  uint8_t r_mem[64];
  int after_hread;        /* what the home does once memory data is in the buffer */
  int upd_pending;
  int flow;               /* FLOW_* of the request class */
  int excl_result;        /* RespErr of an exclusive's completion */
  int owe_wdata, wdata_beats;
  uint8_t req_data[64];
  uint64_t req_mask;
  int comp_after_write;   /* Comp owed to R once the memory write is confirmed */
  int comp_resp, comp_err;
  int wr_ptl;             /* a union of two partial masks that covers the line goes as a partial write */
  uint32_t wr_snoops;     /* a WriteUnique snoops only once R's data is in */
  int wdata_err;
  int atom_line_asked;    /* snoop responses in: the line is complete, or a home read was asked for */
  int atom_line_ready;
  uint64_t atom_target;   /* target bytes of an atomic and the old value it returns */
  uint8_t atom_old[64];
  uint8_t sent_gold[NUM_RN][64];   /* coherent value when a requester sent its snoop or copyback data */
  uint32_t sent_valid;
  rec_ev rec[MAX_REC];
  int nrec;
  long start_seq;
  int stash_t;            /* stash target requester, -1 when the target is not valid */
  int stash_pull;         /* the target's DataPull, -1 until it answers */
  int stash_read;         /* a pulled StashOnce now runs as a read by the target */
  int stash_r_src, stash_r_txn;
  int old_state, old_owner;
  uint32_t old_pres;
  uint32_t pull_mask;     /* DataPull of each snoop response */
  int stash_err;          /* the target's answer carried an error */
  int bcast;              /* the lookup returned broadcast */
  int bcast_hit;          /* ... and the line has an entry, which only the update can change */
  int followup;           /* lost dirty line: 1 while its SnpCleanInvalid round runs, 2 once done */
  int fu_err;             /* the follow-up round carried an error */
  int fu_keep;            /* a read's R keeps the copy the home sent it with DERR */
  int orig_op;            /* opcode as requested, also after a pulled StashOnce became a read */
  uint32_t err_seen;      /* responders of this snoop round whose answer carried an error */
} txn_rec;

/* Model state */
static int g_home, g_sn, g_base, g_slice;
static int g_axi;
static uint32_t g_pattern_seed;
static char g_err[2048];
static long g_checks;
static long g_seq;
static line_rec *g_hash[1 << 16];
static pend_req g_pend[4096];
static txn_rec g_txn[NUM_ID];
static int g_credit[NUM_RN][NUM_CLASS][NUM_PART];
typedef struct { int part; long stamp; } retry_ent;
static retry_ent g_retry[NUM_RN][NUM_CLASS][64];
static int g_nretry[NUM_RN][NUM_CLASS];
static long g_grants[NUM_CLASS];
static long g_wait_worst[NUM_CLASS];
static long g_wait_count[NUM_CLASS];
static long g_retry_overflow;
static int g_next_pull;

/* Flows of this release, set by the testbench; reads, copybacks, Evict and PCrdReturn by default */
static int g_built[128];
static int g_built_set;

/* SnoopMe of each requester's atomics, noted by the requester when it sends one */
static uint8_t g_snoop_me[NUM_RN][4096];

/* Exclusive monitor of each requester */
static int g_mon_valid[NUM_RN];
static uint64_t g_mon_line[NUM_RN];
enum { ERR_BAD_OPCODE = 1, ERR_BAD_SIZE = 2, ERR_BAD_SLICE = 3, ERR_BAD_SOURCE = 4, ERR_MEM_READ = 5,
       ERR_MEM_WRITE = 6, ERR_SNOOP = 7, ERR_UNEXPECTED_RSP = 8, ERR_UNEXPECTED_DAT = 9, ERR_NO_CREDIT = 0xa,
       ERR_RETRY_OVERFLOW = 0xb, ERR_SF_UNCORRECTABLE = 0xc, ERR_SF_POISON_FULL = 0xd };
enum { UNIT_INGRESS = 0, UNIT_TRACKER = 1, UNIT_SNOOP = 2, UNIT_MEMPORT = 3, UNIT_FILTER = 4, UNIT_DATABUF = 5 };

/* Error log. A field of -1 is one the specification leaves open, which the testbench does not check. */
static int g_log_valid, g_log_code, g_log_unit, g_log_src, g_log_txn, g_log_overflow;
static unsigned g_log_status;
static uint64_t g_log_addr;
static int g_err_resperr_read = RESPERR_NDERR;
static int g_err_resperr_other = RESPERR_NDERR;
static long g_unexpected_dat;

/* Errors met per request opcode: snoop answers, requester write data and home reads (index 128
   counts back-invalidations) */
enum { ERRS_SNOOP, ERRS_WRITE, ERRS_READ };
static long g_errs[3][129];

/* Exclusive stores whose monitor check passed and failed at their lookup */
static long g_excl_count[2];

/* Follow-up rounds after a lost dirty line */
static long g_followups;

/* Broadcast lookups that hit the line's entry, and reads of a lost dirty line by the requester
   that the home had left a copy with DERR */
static long g_bcast_hits;
static long g_lost_rereads;

/* Cover events, drained by the testbench's cover points every cycle. The kinds and meeting
   numbers match tb_cover. */
enum { COV_RETIRE = 1, COV_BINV = 2, COV_MEET = 3 };
enum { MEET_SAME_LINE = 1, MEET_SAME_SET, MEET_BINV_BEFORE_LOOKUP, MEET_OTHER_PARTITION, MEET_FOLLOWUP_OWN,
       MEET_FOLLOWUP_LATER, MEET_FWD_BEFORE_ACK, MEET_ACK_BEFORE_FWD, MEET_WRITE_AND_SNOOP_DATA,
       MEET_SNOOP_AND_MEMORY_DATA, MEET_ARRIVAL_RETRIED, MEET_RETRY_OVERFLOW, MEET_STASH_DECLINE_ALL_CLASSES,
       MEET_TWO_EXCLUSIVES, MEET_EXCL_AND_WRITE, MEET_POISON_CLEAR_LOOKUP };
#define COV_RING 4096
typedef struct { int kind, a, b, c; } cov_ev;
static cov_ev g_cov[COV_RING];
static unsigned g_cov_head, g_cov_tail;

static void cover(int kind, int a, int b, int c) {
  if (g_cov_tail - g_cov_head >= COV_RING) return;
  cov_ev *e = &g_cov[g_cov_tail++ % COV_RING];
  e->kind = kind; e->a = a; e->b = b; e->c = c;
}

int cm_cover_pop(int *kind, int *a, int *b, int *c) {
  if (g_cov_head == g_cov_tail) return 0;
  cov_ev *e = &g_cov[g_cov_head++ % COV_RING];
  *kind = e->kind; *a = e->a; *b = e->b; *c = e->c;
  return 1;
}

/* Filter sets with a poisoned way, and a double error that no lookup has found yet (way + 1) */
#define SF_SETS 4096
static uint8_t g_set_poisoned[SF_SETS];
#define POISON_ENTRIES 4
static int g_poison_used;
static int g_sf_overflow;
static uint8_t g_set_err_way[SF_SETS];
static int line_set(uint64_t line) { return (int)((line >> 4) & (SF_SETS - 1)); }

static int fail(const char *fmt, ...) {
  va_list ap;
  va_start(ap, fmt);
  vsnprintf(g_err, sizeof(g_err), fmt, ap);
  va_end(ap);
  return 1;
}

static int rn_unique(int s);

static void log_error(int code, int unit, int src, uint64_t addr, int txn) {
  g_log_status |= 1u << code;
  if (g_log_valid) { g_log_overflow = 1; return; }
  g_log_valid = 1;
  g_log_code = code;
  g_log_unit = unit;
  g_log_src = src;
  g_log_addr = addr;
  g_log_txn = txn;
}

/* A data beat that nothing expects is dropped, never merged, and logged by the unit of its
   opcode: the tracker for requester write data and WriteDataCancel, the snoop engine for snoop
   data, and the data buffer for any other beat */
static int unexpected_dat(int src, int txn, int opcode) {
  int unit = UNIT_DATABUF;
  if (opcode == DAT_COPY_BACK_WR_DATA || opcode == DAT_NON_COPY_BACK_WR_DATA || opcode == DAT_WRITE_DATA_CANCEL)
    unit = UNIT_TRACKER;
  if (opcode == DAT_SNP_RESP_DATA || opcode == DAT_SNP_RESP_DATA_PTL || opcode == DAT_SNP_RESP_DATA_FWDED)
    unit = UNIT_SNOOP;
  log_error(ERR_UNEXPECTED_DAT, unit, src, 0, txn);
  g_unexpected_dat++;
  return 0;
}

void cm_log_clear(void) { g_log_valid = 0; g_log_overflow = 0; g_log_status = 0; }

int cm_log_status(void) { return (int)g_log_status; }

int cm_log_view(int *code, int *unit, int *src, long long *addr, int *txn, int *overflow) {
  *code = g_log_code; *unit = g_log_unit; *src = g_log_src; *addr = (long long)g_log_addr; *txn = g_log_txn;
  *overflow = g_log_overflow;
  return g_log_valid;
}

/* Initial memory contents: a hash of the line address and the byte */
static uint8_t pattern_byte(uint64_t line, int b) {
  uint64_t x = line * 0x9e3779b97f4a7c15ULL + (uint64_t)b * 0xbf58476d1ce4e5b9ULL + g_pattern_seed;
  x ^= x >> 31;
  x *= 0x94d049bb133111ebULL;
  x ^= x >> 29;
  return (uint8_t)x;
}

static line_rec *get_line(uint64_t line) {
  unsigned h = (unsigned)((line ^ (line >> 16) ^ (line >> 32)) & 0xffff);
  for (line_rec *p = g_hash[h]; p; p = p->next) if (p->line == line) return p;
  line_rec *p = (line_rec *)calloc(1, sizeof(line_rec));
  p->line = line;
  for (int b = 0; b < 64; b++) p->mem[b] = p->gold[b] = pattern_byte(line, b);
  p->active = -1;
  p->axi_arid = -1;
  p->next = g_hash[h];
  g_hash[h] = p;
  return p;
}

static void free_lines(void) {
  for (int h = 0; h < (1 << 16); h++) {
    line_rec *p = g_hash[h];
    while (p) { line_rec *n = p->next; free(p); p = n; }
    g_hash[h] = 0;
  }
}

static void bits_to_bytes(const svBitVecVal *v, uint8_t *out) {
  for (int w = 0; w < 8; w++)
    for (int b = 0; b < 4; b++) out[w * 4 + b] = (uint8_t)(v[w] >> (8 * b));
}

static void bytes_to_bits(const uint8_t *in, svBitVecVal *v) {
  for (int w = 0; w < 8; w++)
    v[w] = (uint32_t)in[w * 4] | ((uint32_t)in[w * 4 + 1] << 8) |
           ((uint32_t)in[w * 4 + 2] << 16) | ((uint32_t)in[w * 4 + 3] << 24);
}

static int rn_of(int node) {
  int r = node - g_base;
  return (r >= 0 && r < NUM_RN) ? r : -1;
}

static int resp_dirty(int resp) { return (resp & 4) != 0; }

static int req_class(int qos) { return (qos >> 2) & 3; }

static int is_read(int op) {
  return op == REQ_READ_SHARED || op == REQ_READ_CLEAN || op == REQ_READ_ONCE ||
         op == REQ_READ_NO_SNP || op == REQ_READ_UNIQUE || op == REQ_READ_NOT_SHARED_DIRTY;
}
static int is_shared_read(int op) {
  return op == REQ_READ_SHARED || op == REQ_READ_CLEAN || op == REQ_READ_NOT_SHARED_DIRTY;
}
static int is_copyback(int op) {
  return op == REQ_WRITE_BACK_FULL || op == REQ_WRITE_BACK_PTL || op == REQ_WRITE_CLEAN_FULL;
}
static int is_write_shape(int op) {
  return is_copyback(op) || op == REQ_WRITE_UNIQUE_PTL || op == REQ_WRITE_UNIQUE_FULL ||
         op == REQ_WRITE_NO_SNP_PTL || op == REQ_WRITE_NO_SNP_FULL ||
         op == REQ_WRITE_UNIQUE_FULL_STASH || (op >= REQ_ATOMIC_FIRST && op <= REQ_ATOMIC_COMPARE);
}
static int atomic_with_data(int op) { return op > REQ_ATOMIC_STORE_LAST && op <= REQ_ATOMIC_COMPARE; }
static int is_atomic(int op) { return op >= REQ_ATOMIC_FIRST && op <= REQ_ATOMIC_COMPARE; }
static int known_opcode(int op) {
  switch (op) {
    case REQ_PCRD_RETURN: case REQ_READ_SHARED: case REQ_READ_CLEAN: case REQ_READ_ONCE:
    case REQ_READ_NO_SNP: case REQ_READ_UNIQUE: case REQ_READ_NOT_SHARED_DIRTY:
    case REQ_CLEAN_SHARED: case REQ_CLEAN_INVALID: case REQ_MAKE_INVALID: case REQ_CLEAN_UNIQUE:
    case REQ_MAKE_UNIQUE: case REQ_EVICT: case REQ_WRITE_CLEAN_FULL: case REQ_WRITE_UNIQUE_PTL:
    case REQ_WRITE_UNIQUE_FULL: case REQ_WRITE_BACK_PTL: case REQ_WRITE_BACK_FULL:
    case REQ_WRITE_NO_SNP_PTL: case REQ_WRITE_NO_SNP_FULL: case REQ_WRITE_UNIQUE_FULL_STASH:
    case REQ_STASH_ONCE_UNIQUE: case REQ_STASH_ONCE_SHARED:
      return 1;
    default:
      return op >= REQ_ATOMIC_FIRST && op <= REQ_ATOMIC_COMPARE;
  }
}
static int supported_opcode(int op) {
  if (g_built_set) return op == REQ_PCRD_RETURN || g_built[op & 127];
  return is_read(op) || op == REQ_EVICT || is_copyback(op) || op == REQ_PCRD_RETURN;
}
static int is_stash(int op) {
  return op == REQ_WRITE_UNIQUE_FULL_STASH || op == REQ_STASH_ONCE_UNIQUE || op == REQ_STASH_ONCE_SHARED;
}
static int is_new_class(int op) {
  return op == REQ_CLEAN_UNIQUE || op == REQ_MAKE_UNIQUE || op == REQ_CLEAN_SHARED || op == REQ_CLEAN_INVALID ||
         op == REQ_MAKE_INVALID || op == REQ_WRITE_NO_SNP_FULL || op == REQ_WRITE_NO_SNP_PTL ||
         op == REQ_WRITE_UNIQUE_FULL || op == REQ_WRITE_UNIQUE_PTL || is_atomic(op);
}

/* Size and alignment rules of the request shapes */
static int size_legal(int op, int size, uint64_t addr) {
  if (size > 6) return 0;
  uint64_t bytes = 1ULL << size;
  int ptl_ok = op == REQ_READ_NO_SNP || op == REQ_READ_ONCE || op == REQ_WRITE_NO_SNP_PTL ||
               op == REQ_WRITE_UNIQUE_PTL;
  int atomic_small = (op >= REQ_ATOMIC_FIRST && op <= REQ_ATOMIC_SWAP);
  if (atomic_small) return size <= 3 && (addr % bytes) == 0;
  if (op == REQ_ATOMIC_COMPARE) return size >= 1 && size <= 5 && (addr % bytes) == 0;
  if (ptl_ok) return (addr % bytes) == 0;
  return size == 6 && (addr % 64) == 0;
}

static const char *op_name(int op) {
  static char buf[16];
  switch (op) {
    case REQ_READ_SHARED: return "ReadShared";
    case REQ_READ_CLEAN: return "ReadClean";
    case REQ_READ_ONCE: return "ReadOnce";
    case REQ_READ_NO_SNP: return "ReadNoSnp";
    case REQ_READ_UNIQUE: return "ReadUnique";
    case REQ_READ_NOT_SHARED_DIRTY: return "ReadNotSharedDirty";
    case REQ_EVICT: return "Evict";
    case REQ_WRITE_BACK_FULL: return "WriteBackFull";
    case REQ_WRITE_BACK_PTL: return "WriteBackPtl";
    case REQ_WRITE_CLEAN_FULL: return "WriteCleanFull";
    case REQ_CLEAN_UNIQUE: return "CleanUnique";
    case REQ_MAKE_UNIQUE: return "MakeUnique";
    case REQ_CLEAN_SHARED: return "CleanShared";
    case REQ_CLEAN_INVALID: return "CleanInvalid";
    case REQ_MAKE_INVALID: return "MakeInvalid";
    case REQ_WRITE_NO_SNP_FULL: return "WriteNoSnpFull";
    case REQ_WRITE_NO_SNP_PTL: return "WriteNoSnpPtl";
    case REQ_WRITE_UNIQUE_FULL: return "WriteUniqueFull";
    case REQ_WRITE_UNIQUE_PTL: return "WriteUniquePtl";
    case REQ_WRITE_UNIQUE_FULL_STASH: return "WriteUniqueFullStash";
    case REQ_STASH_ONCE_UNIQUE: return "StashOnceUnique";
    case REQ_STASH_ONCE_SHARED: return "StashOnceShared";
    case REQ_ATOMIC_SWAP: return "AtomicSwap";
    case REQ_ATOMIC_COMPARE: return "AtomicCompare";
    default:
      if (is_atomic(op)) {
        static const char *alu[] = {"ADD", "CLR", "EOR", "SET", "SMAX", "SMIN", "UMAX", "UMIN"};
        snprintf(buf, sizeof(buf), "Atomic%s%s", op <= REQ_ATOMIC_STORE_LAST ? "Store" : "Load", alu[op & 7]);
        return buf;
      } snprintf(buf, sizeof(buf), "op%02x", op); return buf;
  }
}

/* ------------------------------------------------------------------ */
/* Setup */

void cm_setup(int home_nid, int sn_nid, int rn_base, int slice, int pattern_seed) {
  g_home = home_nid;
  g_sn = sn_nid;
  g_base = rn_base;
  g_slice = slice;
  g_pattern_seed = (uint32_t)pattern_seed;
}

void cm_set_built(int op, int built) {
  g_built[op & 127] = built != 0;
  g_built_set = 1;
}

int cm_built(int op) { return supported_opcode(op & 127); }

/* Monitor of a requester: the line it holds, or -1 */
long long cm_monitor(int r) { return g_mon_valid[r & 31] ? (long long)g_mon_line[r & 31] : -1; }

void cm_reset(void) {
  free_lines();
  memset(g_snoop_me, 0, sizeof(g_snoop_me));
  memset(g_mon_valid, 0, sizeof(g_mon_valid));
  memset(g_pend, 0, sizeof(g_pend));
  memset(g_txn, 0, sizeof(g_txn));
  memset(g_credit, 0, sizeof(g_credit));
  memset(g_nretry, 0, sizeof(g_nretry));
  memset(g_grants, 0, sizeof(g_grants));
  memset(g_set_poisoned, 0, sizeof(g_set_poisoned));
  memset(g_set_err_way, 0, sizeof(g_set_err_way));
  g_poison_used = 0;
  g_sf_overflow = 0;
  memset(g_errs, 0, sizeof(g_errs));
  memset(g_excl_count, 0, sizeof(g_excl_count));
  g_followups = 0;
  g_bcast_hits = 0;
  g_lost_rereads = 0;
  g_seq = 0;
  cm_log_clear();
}

const char *cm_error(void) { return g_err; }

long long cm_checks(void) { return g_checks; }

void cm_mem_pattern(long long line, svBitVecVal *d0, svBitVecVal *d1) {
  uint8_t b[64];
  for (int i = 0; i < 64; i++) b[i] = pattern_byte((uint64_t)line, i);
  bytes_to_bits(b, d0);
  bytes_to_bits(b + 32, d1);
}

long long cm_starvation_worst(int cls) { return g_wait_worst[cls & 3]; }
long long cm_starvation_count(int cls) { return g_wait_count[cls & 3]; }
void cm_starvation_clear(void) {
  memset(g_wait_worst, 0, sizeof(g_wait_worst));
  memset(g_wait_count, 0, sizeof(g_wait_count));
}
long long cm_retry_overflows(void) { return g_retry_overflow; }

/* Shared entries that may be in use, sum over partitions of the usage above each minimum
   (mins holds one byte per partition). Requests not yet answered, transactions still owing a
   message and credits not yet spent each count for an ID, so the home uses no more. */
int cm_shared_upper(const svBitVecVal *mins) {
  int used[NUM_PART] = {0};
  int shared = 0;
  for (int i = 0; i < 4096; i++)
    if (g_pend[i].used && !g_pend[i].error) used[g_pend[i].part & 15]++;
  for (int id = 0; id < NUM_REQ_ID; id++)
    if (g_txn[id].active) used[g_txn[id].req.part & 15]++;
  for (int r = 0; r < NUM_RN; r++)
    for (int c = 0; c < NUM_CLASS; c++)
      for (int p = 0; p < NUM_PART; p++) used[p] += g_credit[r][c][p];
  for (int p = 0; p < NUM_PART; p++) {
    int min = (int)((mins[p / 4] >> (8 * (p % 4))) & 0xff);
    if (used[p] > min) shared += used[p] - min;
  }
  return shared;
}

/* ------------------------------------------------------------------ */
/* Pending requests */

static pend_req *find_pend(int src, int txn) {
  for (int i = 0; i < 4096; i++)
    if (g_pend[i].used && g_pend[i].src == src && g_pend[i].txn == txn) return &g_pend[i];
  return 0;
}

static pend_req *oldest_pend(uint64_t line) {
  pend_req *best = 0;
  for (int i = 0; i < 4096; i++) {
    pend_req *p = &g_pend[i];
    if (p->used && !p->error && p->line == line && (!best || p->seq < best->seq)) best = p;
  }
  return best;
}

static pend_req *new_pend(void) {
  for (int i = 0; i < 4096; i++)
    if (!g_pend[i].used) { memset(&g_pend[i], 0, sizeof(pend_req)); g_pend[i].used = 1; return &g_pend[i]; }
  return 0;
}

/* A request flit entered RXREQ */
/* A request meets the transactions and requests already at the home on its line or set */
static void cover_arrival(int r, int cls, int part, uint64_t line) {
  line_rec *L = get_line(line);
  int same_line = 0, other_part = 0;
  if (L->active >= 0) {
    txn_rec *a = &g_txn[L->active];
    same_line = 1;
    if (a->binv) cover(COV_MEET, MEET_BINV_BEFORE_LOOKUP, 0, 0);
    else if (a->bound && a->req.part != part) other_part = 1;
    if (a->followup == 1 && ((a->snp_targets >> r) & 1)) cover(COV_MEET, MEET_FOLLOWUP_LATER, 0, 0);
  }
  for (int i = 0; i < 4096; i++)
    if (g_pend[i].used && !g_pend[i].error && g_pend[i].line == line) {
      same_line = 1;
      if (g_pend[i].part != part) other_part = 1;
    }
  if (same_line) cover(COV_MEET, MEET_SAME_LINE, 0, 0);
  if (other_part) cover(COV_MEET, MEET_OTHER_PARTITION, 0, 0);
  for (int id = 0; id < NUM_REQ_ID; id++)
    if (g_txn[id].active && g_txn[id].line != line && line_set(g_txn[id].line) == line_set(line)) {
      cover(COV_MEET, MEET_SAME_SET, 0, 0);
      break;
    }
  (void)cls;
}

int cm_rxreq(int src, int txn, int opcode, int size, long long addr, int qos, int part,
             int allow_retry, int pcrd_type, int excl) {
  int r = rn_of(src);
  int cls = req_class(qos);
  int error = 0;

  if (opcode == REQ_PCRD_RETURN) {
    if (r < 0) {
      log_error(ERR_BAD_SOURCE, UNIT_INGRESS, src, (uint64_t)addr, txn);
      return 0;
    }
    if (g_credit[r][pcrd_type & 3][part & 15] > 0) g_credit[r][pcrd_type & 3][part & 15]--;
    else log_error(ERR_NO_CREDIT, UNIT_INGRESS, src, (uint64_t)addr, txn);
    return 0;
  }

  if (!allow_retry) {
    if (r >= 0 && g_credit[r][cls][part & 15] > 0) {
      g_credit[r][cls][part & 15]--;
    } else {
      error = 1;
    }
  }
  if (r < 0) error = ERR_BAD_SOURCE;
  else if (!known_opcode(opcode) || !supported_opcode(opcode)) error = ERR_BAD_OPCODE;
  else if (!size_legal(opcode, size, (uint64_t)addr)) error = ERR_BAD_SIZE;
  else if ((((uint64_t)addr >> 6) & 0xf) != (uint64_t)g_slice) error = ERR_BAD_SLICE;
  else if (error) error = ERR_NO_CREDIT;
  if (error) log_error(error, UNIT_INGRESS, src, (uint64_t)addr, txn);

  if (find_pend(src, txn)) return fail("requester node 0x%02x reused TxnID 0x%03x while outstanding", src, txn);
  if (!error) cover_arrival(r, cls, part, (uint64_t)addr >> 6);
  pend_req *p = new_pend();
  if (!p) return fail("model pending-request table full");
  p->rn = r;
  p->src = src;
  p->txn = txn;
  p->opcode = opcode;
  p->size = size;
  p->qos = qos;
  p->part = part;
  p->allow_retry = allow_retry;
  p->excl = excl;
  p->snoop_me = (r >= 0 && is_atomic(opcode)) ? g_snoop_me[r][txn & 0xfff] : 0;
  p->addr = (uint64_t)addr;
  p->line = (uint64_t)addr >> 6;
  p->seq = g_seq++;
  p->error = error;
  return 0;
}

/* Stash fields of the request flit just taken by cm_rxreq */
void cm_rxreq_stash(int src, int txn, int valid, int nid) {
  pend_req *p = find_pend(src, txn);
  if (p) {
    p->stash_valid = valid != 0;
    p->stash_nid = nid;
  }
}

/* DataPull of the response flit that cm_rxrsp takes next */
void cm_rxrsp_pull(int pull) { g_next_pull = pull != 0; }

/* ------------------------------------------------------------------ */
/* Transactions */

static void add_exp(txn_rec *t, int kind, int tgt, int opcode, int resp, int resp_err, int beat, int fwd) {
  if (t->nexp >= MAX_EXP) {
    fprintf(stderr, "model expectation table overflow on ID %d\n", t->id);
    abort();
  }
  exp_msg *e = &t->exp[t->nexp++];
  e->kind = kind;
  e->tgt = tgt;
  e->opcode = opcode;
  e->resp = resp;
  e->resp_err = resp_err;
  e->beat = beat;
  e->fwd = fwd;
}

static void del_exp(txn_rec *t, int i) {
  for (int j = i; j + 1 < t->nexp; j++) t->exp[j] = t->exp[j + 1];
  t->nexp--;
}

static int find_exp(txn_rec *t, int kind, int tgt, int beat) {
  for (int i = 0; i < t->nexp; i++)
    if (t->exp[i].kind == kind && (tgt < 0 || t->exp[i].tgt == tgt) && (beat < 0 || t->exp[i].beat == beat))
      return i;
  return -1;
}

static const char *exp_name[] = {"snoop", "DMT ReadNoSnp", "home ReadNoSnp", "memory write", "write data beat",
                                  "response", "CompData beat"};

static void describe_owed(txn_rec *t, char *buf, int len) {
  int n = snprintf(buf, len, "%d messages", t->nexp);
  for (int i = 0; i < t->nexp && n < len - 40; i++)
    n += snprintf(buf + n, len - n, "%s%s", i ? ", " : " (", exp_name[t->exp[i].kind]);
  if (t->nexp) n += snprintf(buf + n, len - n, ")");
  if (t->owe_compack) n += snprintf(buf + n, len - n, ", CompAck");
  if (t->snp_resp != t->snp_targets) n += snprintf(buf + n, len - n, ", snoop responses 0x%08x", t->snp_targets & ~t->snp_resp);
  if (t->owe_cbwd) n += snprintf(buf + n, len - n, ", copyback data");
  if (t->owe_sub_dbid) n += snprintf(buf + n, len - n, ", subordinate DBIDResp");
  if (t->owe_sub_comp) n += snprintf(buf + n, len - n, ", subordinate Comp");
  if (t->owe_hread) n += snprintf(buf + n, len - n, ", memory read data");
}

/* Set the requester's future filter view from the lookup write of the request */
static void lookup_write(txn_rec *t) {
  line_rec *L = t->L;
  int r = t->req.rn;
  uint32_t rb = 1u << r;
  uint32_t P = L->sf_pres & ~rb;
  int op = t->req.opcode;
  int owner_is_r = (L->sf_state == SF_O || L->sf_state == SF_U) && L->sf_owner == r;

  if (is_shared_read(op)) {
    if (L->sf_state == SF_I || P == 0) { L->sf_state = SF_U; L->sf_owner = r; L->sf_pres = rb; }
    else if (L->sf_state == SF_S || owner_is_r) { L->sf_state = SF_S; L->sf_pres = P | rb; }
    else { L->sf_state = SF_O; L->sf_pres = P | rb; }
  } else if (op == REQ_READ_UNIQUE) {
    L->sf_pres = (L->sf_state == SF_I) ? rb : (P | rb);
    L->sf_state = SF_U; L->sf_owner = r;
  } else if (op == REQ_EVICT || op == REQ_WRITE_BACK_FULL || op == REQ_WRITE_BACK_PTL) {
    L->sf_pres = P;
    if (owner_is_r) L->sf_state = P ? SF_S : SF_I;
    else if (P == 0) L->sf_state = SF_I;
  } else if (op == REQ_WRITE_CLEAN_FULL) {
    if (owner_is_r && L->sf_state == SF_O) L->sf_state = SF_S;
  } else if ((t->flow == FLOW_CLEAN_UNIQUE && !t->req.excl) || t->flow == FLOW_MAKE_UNIQUE) {
    L->sf_pres = (L->sf_state == SF_I) ? rb : (P | rb);
    L->sf_state = SF_U; L->sf_owner = r;
  }
  if (L->sf_state == SF_I) { L->sf_pres = 0; L->sf_owner = 0; }
  L->lookup_pres = L->sf_pres;
}

/* What the requester gets when memory serves the read */
static int dmt_resp(txn_rec *t) {
  int op = t->req.opcode;
  if (op == REQ_READ_NO_SNP || op == REQ_READ_ONCE) return RESP_I;
  if (op == REQ_READ_UNIQUE) return RESP_UC;
  uint32_t P = t->e_pres & ~(1u << t->req.rn);
  if (t->e_state == SF_I || P == 0) return RESP_UC;
  return RESP_SC;
}

/* Monitors at the serialization point. Returns whether an exclusive store succeeds. */
static int monitor_clear(uint64_t line, int keep) {
  int cleared = 0;
  for (int i = 0; i < NUM_RN; i++)
    if (i != keep && g_mon_valid[i] && g_mon_line[i] == line) { g_mon_valid[i] = 0; cleared++; }
  return cleared;
}

static int monitor_event(txn_rec *t) {
  int op = t->req.opcode, r = t->req.rn, excl = t->req.excl;
  uint64_t line = t->line;
  if (excl && (is_shared_read(op) || op == REQ_READ_NO_SNP)) {
    g_mon_valid[r] = 1;
    g_mon_line[r] = line;
    return 1;
  }
  if (excl && (op == REQ_CLEAN_UNIQUE || op == REQ_WRITE_NO_SNP_FULL || op == REQ_WRITE_NO_SNP_PTL)) {
    if (!g_mon_valid[r] || g_mon_line[r] != line) return 0;
    /* an exclusive CleanUnique also needs the lookup to record R, since it never allocates, or
       a broadcast lookup */
    if (op == REQ_CLEAN_UNIQUE && !t->bcast && (t->L->sf_state == SF_I || !((t->L->sf_pres >> r) & 1)))
      return 0;
    if (monitor_clear(line, r)) cover(COV_MEET, MEET_TWO_EXCLUSIVES, 0, 0);
    g_mon_valid[r] = 0;
    return 1;
  }
  if (op == REQ_READ_UNIQUE || op == REQ_MAKE_UNIQUE || op == REQ_MAKE_INVALID || op == REQ_CLEAN_UNIQUE ||
      op == REQ_WRITE_UNIQUE_FULL || op == REQ_WRITE_UNIQUE_FULL_STASH ||
      op == REQ_WRITE_UNIQUE_PTL || op == REQ_WRITE_NO_SNP_FULL || op == REQ_WRITE_NO_SNP_PTL ||
      (op >= REQ_ATOMIC_FIRST && op <= REQ_ATOMIC_COMPARE))
    if (monitor_clear(line, r)) cover(COV_MEET, MEET_EXCL_AND_WRITE, 0, 0);
  return 1;
}

static void snoop_set(txn_rec *t, uint32_t targets, int opcode) {
  t->snp_op = opcode;
  t->snp_targets = targets;
  for (int i = 0; i < NUM_RN; i++)
    if (targets & (1u << i)) add_exp(t, X_SNP, i, opcode, 0, 0, 0, 0);
}

static void decide_flow(txn_rec *t);
static void stash_serialize(txn_rec *t);
static void decide_stash(txn_rec *t);

static void serialize(txn_rec *t) {
  line_rec *L = t->L;
  int op = t->req.opcode;
  int r = t->req.rn;
  uint32_t P = L->sf_pres & ~(1u << r);

  t->e_state = L->sf_state;
  t->e_owner = L->sf_owner;
  t->e_pres = L->sf_pres;
  t->q = -1;
  if ((L->sf_state == SF_O || L->sf_state == SF_U) && L->sf_owner != r && !t->bcast) t->q = L->sf_owner;
  t->r_beat_err[0] = t->r_beat_err[1] = RESPERR_OK;
  if (is_read(op) && L->lost_keeper == r + 1) {
    g_lost_rereads++;
    L->lost_keeper = 0;
  }
  if (is_stash(op)) {
    monitor_event(t);
    stash_serialize(t);
    g_checks++;
    return;
  }

  if (t->bcast && is_read(op) && op != REQ_READ_NO_SNP) {
    /* every other requester may hold the line dirty, so each gets the non-forwarding snoop of
       the read, and R's response waits for all their answers */
    static const int bcast_snoop[8] = {0, SNP_SHARED, SNP_CLEAN, SNP_ONCE, 0, SNP_UNIQUE, SNP_NOT_SHARED_DIRTY, 0};
    t->owe_compack = 1;
    snoop_set(t, ~(1u << r), bcast_snoop[op & 7]);
  } else if (op == REQ_READ_NO_SNP) {
    t->r_resp = RESP_I;
    t->r_from_mem = 1;
    memcpy(t->r_mem, L->mem, 64);
    add_exp(t, X_DMT, r, 0, RESP_I, 0, 0, 0);
    t->owe_compack = 1;
    t->decided = 1;
  } else if (op == REQ_READ_ONCE) {
    t->r_resp = RESP_I;
    t->owe_compack = 1;
    if (t->q >= 0) {
      t->snp_op = SNP_ONCE_FWD;
      t->snp_fwd = 1;
      t->snp_targets = 1u << t->q;
      add_exp(t, X_SNP, t->q, SNP_ONCE_FWD, 0, 0, 0, 1);
    } else {
      add_exp(t, X_DMT, r, 0, RESP_I, 0, 0, 0);
      t->decided = 1;
    }
  } else if (is_shared_read(op)) {
    t->owe_compack = 1;
    if (L->sf_state == SF_I || P == 0) {
      t->r_resp = RESP_UC;
      add_exp(t, X_DMT, r, 0, RESP_UC, 0, 0, 0);
      t->decided = 1;
    } else if (L->sf_state == SF_S || t->q < 0) {
      t->r_resp = RESP_SC;
      add_exp(t, X_DMT, r, 0, RESP_SC, 0, 0, 0);
      t->decided = 1;
    } else {
      t->r_resp = RESP_SC;
      t->snp_op = op == REQ_READ_SHARED ? SNP_SHARED_FWD :
                  op == REQ_READ_CLEAN ? SNP_CLEAN_FWD : SNP_NOT_SHARED_DIRTY_FWD;
      t->snp_fwd = 1;
      t->snp_targets = 1u << t->q;
      add_exp(t, X_SNP, t->q, t->snp_op, 0, 0, 0, 1);
    }
  } else if (op == REQ_READ_UNIQUE) {
    t->owe_compack = 1;
    if (L->sf_state == SF_I || P == 0) {
      t->r_resp = RESP_UC;
      add_exp(t, X_DMT, r, 0, RESP_UC, 0, 0, 0);
      t->decided = 1;
    } else {
      t->snp_op = SNP_UNIQUE;
      t->snp_targets = P;
      for (int i = 0; i < NUM_RN; i++)
        if (P & (1u << i)) add_exp(t, X_SNP, i, SNP_UNIQUE, 0, 0, 0, 0);
    }
  } else if (is_copyback(op)) {
    add_exp(t, X_RSP, r, RSP_COMP_DBID_RESP, RESP_I, RESPERR_OK, 0, 0);
    t->owe_cbwd = 1;
    t->decided = 1;
  } else if (op == REQ_EVICT) {
    add_exp(t, X_RSP, r, RSP_COMP, RESP_I, RESPERR_OK, 0, 0);
    t->decided = 1;
  }

  /* Dataless requests and non-copyback writes */
  int excl_ok = t->stash_read ? 1 : monitor_event(t);
  if (t->bcast) P = ~(1u << r);
  int excl_form = t->req.excl && (op == REQ_CLEAN_UNIQUE || op == REQ_WRITE_NO_SNP_FULL || op == REQ_WRITE_NO_SNP_PTL);
  if (excl_form) g_excl_count[excl_ok ? 0 : 1]++;
  t->excl_result = excl_form ? (excl_ok ? RESPERR_EXOK : RESPERR_OK) : RESPERR_OK;
  t->comp_err = t->excl_result;
  t->comp_resp = RESP_I;
  if (op == REQ_CLEAN_UNIQUE) {
    t->owe_compack = 1;
    if (!excl_ok) {
      t->flow = FLOW_CLEAN_UNIQUE_FAIL;
      add_exp(t, X_RSP, r, RSP_COMP, RESP_SC, RESPERR_OK, 0, 0);
      t->decided = 1;
    } else {
      t->flow = FLOW_CLEAN_UNIQUE;
      t->comp_resp = RESP_UC;
      snoop_set(t, P, SNP_CLEAN_INVALID);
    }
  } else if (op == REQ_MAKE_UNIQUE) {
    t->flow = FLOW_MAKE_UNIQUE;
    t->owe_compack = 1;
    t->comp_resp = RESP_UC;
    snoop_set(t, P, SNP_MAKE_INVALID);
  } else if (op == REQ_CLEAN_SHARED) {
    t->flow = FLOW_CLEAN_SHARED;
    snoop_set(t, t->bcast ? P : t->q >= 0 ? 1u << t->q : 0, SNP_CLEAN_SHARED);
  } else if (op == REQ_CLEAN_INVALID) {
    t->flow = FLOW_CLEAN_INVALID;
    snoop_set(t, P, SNP_CLEAN_INVALID);
  } else if (op == REQ_MAKE_INVALID) {
    t->flow = FLOW_MAKE_INVALID;
    snoop_set(t, P, SNP_MAKE_INVALID);
  } else if (op == REQ_WRITE_NO_SNP_FULL || op == REQ_WRITE_NO_SNP_PTL) {
    t->flow = FLOW_WRITE_NO_SNP;
    t->owe_wdata = 1;
    add_exp(t, X_RSP, r, RSP_DBID_RESP, RESP_I, RESPERR_OK, 0, 0);
  } else if (op == REQ_WRITE_UNIQUE_FULL || op == REQ_WRITE_UNIQUE_PTL) {
    t->flow = op == REQ_WRITE_UNIQUE_FULL ? FLOW_WRITE_UNIQUE_FULL : FLOW_WRITE_UNIQUE_PTL;
    t->owe_wdata = 1;
    t->wr_snoops = P;
    add_exp(t, X_RSP, r, RSP_DBID_RESP, RESP_I, RESPERR_OK, 0, 0);
  } else if (is_atomic(op)) {
    /* SnoopMe adds R whatever the filter records, and a broadcast snoops every other requester */
    uint32_t me = t->req.snoop_me ? 1u << r : 0;
    t->flow = FLOW_ATOMIC;
    t->owe_wdata = 1;
    add_exp(t, X_RSP, r, RSP_DBID_RESP, RESP_I, RESPERR_OK, 0, 0);
    snoop_set(t, P | me, SNP_UNIQUE);
  }
  if (!t->bcast) lookup_write(t);
  if (t->flow) decide_flow(t);
  g_checks++;
}

/* The update of a broadcast request that missed writes the holders it found into a way of its own,
   poisoned set or not, and is dropped only while the poisoned-way table has overflowed. Reads and
   CleanUnique and MakeUnique send one, after a follow-up too; other classes leave no copy to
   record. A ReadOnce records the holders as the responses left them, a shared read records them
   with R, and a unique one R alone. */
static void record_broadcast(txn_rec *t) {
  line_rec *L = t->L;
  int op = t->req.opcode;
  int r = t->req.rn;
  uint32_t kept = 0;
  int dirty_owner = -1, count = 0;
  if (g_sf_overflow) return;
  for (int i = 0; i < NUM_RN; i++) {
    if (!((t->snp_targets >> i) & 1) || (t->resp_state[i] & 3) == RESP_I) continue;
    kept |= 1u << i;
    count++;
    if ((t->resp_state[i] & 3) == RESP_SD) dirty_owner = i;
  }
  if (t->followup == 2 && (t->flow == FLOW_CLEAN_UNIQUE || t->flow == FLOW_MAKE_UNIQUE)) {
    L->sf_state = SF_U; L->sf_owner = r; L->sf_pres = 1u << r;
  } else if (t->followup == 2) {
    if (!t->fu_keep) return;
    L->sf_state = SF_S; L->sf_pres = 1u << r;
  } else if (op == REQ_READ_UNIQUE || t->flow == FLOW_CLEAN_UNIQUE || t->flow == FLOW_MAKE_UNIQUE) {
    L->sf_state = SF_U; L->sf_owner = r; L->sf_pres = 1u << r;
  } else if (op == REQ_READ_ONCE) {
    if (!kept) return;
    L->sf_pres = kept;
    if (count == 1) {
      L->sf_state = SF_U;
      for (int i = 0; i < NUM_RN; i++)
        if ((kept >> i) & 1) L->sf_owner = i;
    } else if (dirty_owner >= 0) {
      L->sf_state = SF_O; L->sf_owner = dirty_owner;
    } else {
      L->sf_state = SF_S;
    }
  } else if (is_shared_read(op)) {
    L->sf_pres = kept | (1u << r);
    L->sf_state = dirty_owner >= 0 ? SF_O : SF_S;
    L->sf_owner = dirty_owner >= 0 ? dirty_owner : r;
  } else {
    return;
  }
  L->unrecorded = 0;
}

/* Filter update after the snoop responses */
static void final_update(txn_rec *t) {
  line_rec *L = t->L;
  int op = t->req.opcode;
  int r = t->req.rn;
  if (t->binv || !t->bound) return;
  if (t->bcast && L->sf_state == SF_I) {
    record_broadcast(t);
    return;
  }
  if (t->followup == 2 && (t->flow == FLOW_CLEAN_UNIQUE || t->flow == FLOW_MAKE_UNIQUE)) {
    L->sf_state = SF_U; L->sf_owner = r; L->sf_pres = 1u << r;
  } else if (t->followup == 2 && t->fu_keep) {
    L->sf_state = SF_S; L->sf_pres = 1u << r;
  } else if (t->followup == 2) {
    L->sf_state = SF_I;
  } else if (t->flow == FLOW_STASH_SNOOP) {
    /* a decline narrows the lookup write back to the old entry */
    L->sf_state = t->old_state; L->sf_owner = t->old_owner; L->sf_pres = t->old_pres;
  } else if (t->flow == FLOW_STASH_WRITE && t->wdata_err) {
    L->sf_state = t->old_state; L->sf_owner = t->old_owner; L->sf_pres = t->old_pres;
  } else if (t->flow == FLOW_STASH_WRITE) {
    if (t->stash_pull) { L->sf_state = SF_U; L->sf_owner = t->stash_t; L->sf_pres = 1u << t->stash_t; }
    else L->sf_state = SF_I;
  } else if (t->bcast && is_read(op)) {
    /* A hit's update writes what the lookup would have written, and the update of the class's
       row, with the holders the responses show. No holder keeps more than SC. ReadOnce has no
       lookup write, so it updates only when the recorded owner is now I. */
    int q = (t->e_state == SF_O || t->e_state == SF_U) && t->e_owner != r ? t->e_owner : -1;
    uint32_t held = 0;
    for (int i = 0; i < NUM_RN; i++)
      if (((t->snp_targets >> i) & 1) && (t->resp_state[i] & 3) != RESP_I) held |= 1u << i;
    if (op == REQ_READ_UNIQUE) {
      L->sf_state = SF_U; L->sf_owner = r; L->sf_pres = 1u << r;
    } else if (op == REQ_READ_ONCE && q >= 0 && (t->resp_state[q] & 3) == RESP_I) {
      L->sf_state = held ? SF_S : SF_I;
      L->sf_pres = held;
    } else if (is_shared_read(op)) {
      L->sf_state = SF_S;
      L->sf_pres = held | (t->r_resp != RESP_I ? 1u << r : 0);
    }
  } else if (op == REQ_READ_UNIQUE && t->snp_targets) {
    L->sf_state = SF_U; L->sf_owner = r; L->sf_pres = 1u << r;
  } else if (is_shared_read(op) && t->q >= 0) {
    int q = t->q;
    int qs = t->resp_state[q];
    if (qs == RESP_SC || qs == RESP_SC_PD) { L->sf_state = SF_S; }
    else if (qs == RESP_I || qs == RESP_I_PD) { L->sf_state = SF_S; L->sf_pres &= ~(1u << q); }
  } else if (op == REQ_READ_ONCE && t->q >= 0) {
    int q = t->q;
    int qs = t->resp_state[q];
    if (qs == RESP_I || qs == RESP_I_PD) {
      L->sf_pres &= ~(1u << q);
      L->sf_state = L->sf_pres ? SF_S : SF_I;
    }
  } else if (t->flow == FLOW_CLEAN_UNIQUE || t->flow == FLOW_MAKE_UNIQUE) {
    L->sf_state = SF_U; L->sf_owner = r; L->sf_pres = 1u << r;
  } else if (t->flow == FLOW_CLEAN_SHARED) {
    if (t->q >= 0 && L->sf_state == SF_O) L->sf_state = SF_S;
  } else if (t->flow == FLOW_ATOMIC) {
    L->sf_state = SF_I;
  } else if (t->flow == FLOW_CLEAN_INVALID || t->flow == FLOW_MAKE_INVALID || t->flow == FLOW_WRITE_UNIQUE_FULL ||
             t->flow == FLOW_WRITE_UNIQUE_PTL) {
    /* bad write data leaves every other copy, so the entry stays unless nothing needed a snoop */
    if (!(t->wdata_err && t->wr_snoops)) L->sf_state = SF_I;
  }
  if (L->sf_state == SF_I) { L->sf_pres = 0; L->sf_owner = 0; }
}

static int read_followup(txn_rec *t);

/* Stash outcome for the cover points: target not valid, not snooped, declined, pulled */
static int stash_outcome(txn_rec *t) {
  if (t->stash_t < 0) return 0;
  return t->stash_pull < 0 ? 1 : t->stash_pull ? 3 : 2;
}

static void cover_retire(txn_rec *t) {
  line_rec *L = t->L;
  if (t->binv) {
    int waiting = 0;
    for (int i = 0; i < 4096; i++)
      if (g_pend[i].used && g_pend[i].line == t->line) waiting++;
    cover(COV_BINV, waiting, 0, 0);
    return;
  }
  if (!t->bound) return;
  int op = t->orig_op;
  int stash = (op >= REQ_WRITE_UNIQUE_FULL_STASH && op <= REQ_STASH_ONCE_SHARED) ? stash_outcome(t) : 0;
  cover(COV_RETIRE, op, t->req.size, L->sf_state | (stash << 4) | (t->bcast << 8));
  if (stash == 2) {
    int classes = 0;
    for (int c = 0; c < NUM_CLASS; c++)
      for (int r = 0; r < NUM_RN; r++)
        if (g_nretry[r][c]) { classes++; break; }
    if (classes == NUM_CLASS) cover(COV_MEET, MEET_STASH_DECLINE_ALL_CLASSES, 0, 0);
  }
  if (t->followup == 2 && (t->flow == FLOW_CLEAN_SHARED || t->flow == FLOW_CLEAN_UNIQUE))
    cover(COV_MEET, MEET_FOLLOWUP_OWN, 0, 0);
  if (!is_atomic(op) && t->req_mask && t->snp_mask) cover(COV_MEET, MEET_WRITE_AND_SNOOP_DATA, 0, 0);
  if (t->snp_mask && t->snp_mask != FULL_MASK && t->hread_beats) cover(COV_MEET, MEET_SNOOP_AND_MEMORY_DATA, 0, 0);
}

/* Once a broadcast request's update is in, every copy of its line is recorded, unless the
   poisoned-way table has overflowed */
static int check_broadcast_recorded(txn_rec *t) {
  line_rec *L = t->L;
  if (!t->bcast || t->binv || g_sf_overflow || L->unrecorded) return 0;
  for (int i = 0; i < NUM_RN; i++)
    if (L->rn_state[i] != ST_I && !((L->sf_pres >> i) & 1))
      return fail("%s from requester %d on line 0x%llx broadcast and left requester %d unrecorded",
                  op_name(t->req.opcode), t->req.rn, (unsigned long long)t->line, i);
  return 0;
}

static int try_complete(txn_rec *t) {
  if (!t->active || !t->bound) return 0;
  if (t->nexp || t->owe_compack || t->owe_cbwd || t->owe_sub_dbid || t->owe_sub_comp || t->owe_hread ||
      t->owe_wdata || t->comp_after_write)
    return 0;
  if (t->binv) {
    if (t->snp_resp != t->snp_sent || (t->snp_sent & t->snp_targets) != t->snp_targets) return 0;
  } else if (t->snp_resp != t->snp_targets) {
    return 0;
  }
  if (!t->decided) return 0;
  if (!t->binv && !t->flow && !t->followup && t->snp_err && t->snp_dirty && t->req.opcode != REQ_READ_UNIQUE &&
      read_followup(t))
    return 0;
  final_update(t);
  if (t->bcast_hit && !g_sf_overflow) t->L->unrecorded = 0;
  if (check_broadcast_recorded(t)) return 1;
  cover_retire(t);
  t->L->active = -1;
  t->active = 0;
  g_checks++;
  return 0;
}

static txn_rec *start_txn(int id, uint64_t line, int *status) {
  *status = 0;
  if (id >= NUM_ID) { *status = fail("home used TxnID %d outside the ID space", id); return 0; }
  txn_rec *t = &g_txn[id];
  if (t->active) {
    char buf[512];
    describe_owed(t, buf, sizeof(buf));
    *status = fail("home reused ID %d for line 0x%llx while its transaction on line 0x%llx still owes %s",
                   id, (unsigned long long)line, (unsigned long long)t->line, buf);
    return 0;
  }
  line_rec *L = get_line(line);
  if (L->active >= 0) {
    txn_rec *o = &g_txn[L->active];
    char buf[512];
    describe_owed(o, buf, sizeof(buf));
    *status = fail("home started ID %d on line 0x%llx while ID %d on that line still owes %s",
                   id, (unsigned long long)line, L->active, buf);
    return 0;
  }
  memset(t, 0, sizeof(txn_rec));
  t->active = 1;
  t->id = id;
  t->line = line;
  t->L = L;
  t->q = -1;
  t->binv = id >= NUM_REQ_ID;
  t->start_poisoned = g_set_poisoned[line_set(line)];
  t->start_seq = g_seq++;
  L->active = id;
  if (L->axi_arid >= 0) {
    if (L->axi_arid != id % 64) {
      *status = fail("AXI read of line 0x%llx on ARID %d, but its transaction is on home ID %d", (unsigned long long)line,
                     L->axi_arid, id);
      return 0;
    }
    rec_ev *e = &t->rec[t->nrec++];
    memset(e, 0, sizeof(*e));
    e->kind = EV_HREAD;
    for (int b = 0; b < 2; b++)
      if ((L->axi_beats >> b) & 1) {
        e = &t->rec[t->nrec++];
        memset(e, 0, sizeof(*e));
        e->kind = EV_SUBDAT; e->data_id = b; e->resp_err = ((L->axi_err >> b) & 1) ? RESPERR_DERR : RESPERR_OK;
      }
    L->axi_arid = -1;
    L->axi_beats = L->axi_err = 0;
  }
  return t;
}

static int handle_snp(txn_rec *t, int tgt_rn, int opcode, int fwd_nid, int fwd_txn,
                      int *e_opcode, int *e_fwd_nid, int *e_fwd_txn);
static int sub_data(txn_rec *t, int data_id, int resp_err);
static int handle_rsp(txn_rec *t, int r, int opcode, int resp, int fwd_state, int resp_err);
static int handle_dat(txn_rec *t, int r, int opcode, int resp, int fwd_state, int resp_err,
                      int data_id, uint32_t be, const uint8_t *data);

/* A memory read into the buffer was issued. In AXI every memory read is a home read, so a
   read the MESH build would serve by DMT is met by a home read and a buffer send. */
static int home_read(txn_rec *t) {
  int h = find_exp(t, X_HREAD, -1, -1);
  int i = g_axi ? find_exp(t, X_DMT, -1, -1) : -1;
  if (h >= 0) {
    del_exp(t, h);
  } else if (i >= 0) {
    t->r_resp = t->exp[i].resp;
    t->after_hread = 0;
    del_exp(t, i);
  } else {
    return fail("home read on ID %d (line 0x%llx) not expected for %s from requester %d", t->id,
                (unsigned long long)t->line, op_name(t->req.opcode), t->req.rn);
  }
  t->owe_hread = 1;
  t->hread_beats = 0;
  g_checks++;
  return 0;
}

/* The memory confirmed a write: Comp from the subordinate, or B in AXI */
static int try_complete(txn_rec *t);
/* A memory write is confirmed (subordinate Comp or AXI B); R's Comp is owed from here */
static int mem_write_done(txn_rec *t, int error) {
  if (error) {
    log_error(ERR_MEM_WRITE, -1, -1, t->line << 6, -1);
    t->comp_err = RESPERR_NDERR;
  }
  t->owe_sub_comp = 0;
  t->wr_issued = 0;
  if (t->comp_after_write) {
    t->comp_after_write = 0;
    add_exp(t, X_RSP, t->req.rn, RSP_COMP, t->comp_resp, t->comp_err, 0, 0);
  }
  return try_complete(t);
}

/* The lookup returns broadcast when it finds a double error in its set, or misses in a set with
   a poisoned way. The model binds a read served by a home read only at its CompData, so a
   poisoned way cleared after the read's first snoop still counts, as the lookup came earlier.
   A broadcast that misses records its holders with its update (record_broadcast). One that hits the
   line's entry (while the table has overflowed, or when the error is in another way) folds
   what its lookup would have written into its update, which writes the holders the responses
   show. A class that snoops nobody sends no update, and one whose row has neither a lookup
   write nor an update leaves the entry as it was. The model stops on a CleanShared that
   hits an entry with an owner other than R, because R is not snooped and the Interface chapter
   does not say whether that update keeps R's bit. */
static int lookup_broadcast(txn_rec *t) {
  int set = line_set(t->line);
  int op = t->req.opcode;
  if (g_set_err_way[set]) {
    uint64_t where = (t->line << 6) | (uint64_t)(g_set_err_way[set] - 1);
    g_set_err_way[set] = 0;
    if (g_poison_used < POISON_ENTRIES) {
      log_error(ERR_SF_UNCORRECTABLE, UNIT_FILTER, 0, where, t->id);
      g_poison_used++;
      g_set_poisoned[set] = 1;
    } else {
      /* A fifth way overflows the table. Whether ERR_SF_UNCORRECTABLE comes with
         ERR_SF_POISON_FULL, and which of the two the log keeps, is not specified, so the test
         reads that log entry itself. */
      log_error(ERR_SF_POISON_FULL, UNIT_FILTER, 0, where, t->id);
      g_sf_overflow = 1;
    }
    t->bcast = 1;
  } else {
    t->bcast = g_sf_overflow || ((g_set_poisoned[set] || t->start_poisoned) && t->L->sf_state == SF_I);
  }
  if (!t->bcast) return 0;
  if (t->L->sf_state != SF_I) {
    t->bcast_hit = 1;
    g_bcast_hits++;
  }
  t->L->unrecorded = 1;
  if (t->bcast_hit && op == REQ_CLEAN_SHARED && (t->L->sf_state == SF_O || t->L->sf_state == SF_U) &&
      t->L->sf_owner != t->req.rn)
    return fail("CleanShared from requester %d on line 0x%llx got a broadcast lookup that hits the line's entry, "
                "whose update the model does not predict", t->req.rn, (unsigned long long)t->line);
  return 0;
}

/* RetToSrc is set exactly on the snoops of a broadcast read other than SnpUnique */
static int check_ret_to_src(txn_rec *t, int opcode, int ret_to_src) {
  int op = t->req.opcode;
  int want = !t->binv && t->bcast && is_read(op) && op != REQ_READ_UNIQUE &&
             (opcode == SNP_SHARED || opcode == SNP_CLEAN || opcode == SNP_ONCE || opcode == SNP_NOT_SHARED_DIRTY);
  if (ret_to_src != want)
    return fail("snoop 0x%02x on ID %d (%s) carries RetToSrc %d, expected %d", opcode, t->id,
                t->binv ? "back-invalidation" : op_name(op), ret_to_src, want);
  g_checks++;
  return 0;
}

static int bind_txn(txn_rec *t, int src, int txn) {
  pend_req *p = find_pend(src, txn);
  if (!p) return fail("home ID %d answers node 0x%02x TxnID 0x%03x, which has no request waiting at the home",
                      t->id, src, txn);
  if (p->error) return fail("home ID %d serves node 0x%02x TxnID 0x%03x, a request that must get an error response",
                            t->id, src, txn);
  if (p->line != t->line)
    return fail("home ID %d works on line 0x%llx for node 0x%02x TxnID 0x%03x, whose request is for line 0x%llx",
                t->id, (unsigned long long)t->line, src, txn, (unsigned long long)p->line);
  /* Requests of one line run in arrival order. Checked where an atomic is involved, where a
     retried head always has its RetryAck out before a later request is accepted. */
  pend_req *o = oldest_pend(p->line);
  if (o && o != p && (is_atomic(p->opcode) || is_atomic(o->opcode)))
    return fail("home ID %d serves %s from node 0x%02x TxnID 0x%03x on line 0x%llx ahead of the older %s from node 0x%02x TxnID 0x%03x",
                t->id, op_name(p->opcode), src, txn, (unsigned long long)p->line, op_name(o->opcode), o->src, o->txn);
  t->req = *p;
  t->orig_op = p->opcode;
  p->used = 0;
  t->bound = 1;
  if (lookup_broadcast(t)) return 1;
  serialize(t);

  /* replay what was seen before the requester was known */
  int nrec = t->nrec;
  t->nrec = 0;
  for (int i = 0; i < nrec; i++) {
    rec_ev *e = &t->rec[i];
    int st = 0, a, b, c;
    if (e->kind == EV_SNP) {
      st = handle_snp(t, e->src, e->opcode, e->fwd_nid, e->fwd_txn, &a, &b, &c);
      if (!st && a != e->opcode)
        st = fail("home ID %d sent snoop opcode 0x%02x to requester %d on line 0x%llx, expected 0x%02x",
                  t->id, e->opcode, e->src, (unsigned long long)t->line, a);
      if (!st && e->ret_to_src) st = check_ret_to_src(t, e->opcode, e->ret_to_src - 1);
    } else if (e->kind == EV_RSP) {
      st = handle_rsp(t, e->src, e->opcode, e->resp, e->fwd_state, e->resp_err);
    } else if (e->kind == EV_HREAD) {
      st = home_read(t);
    } else if (e->kind == EV_SUBDAT) {
      st = sub_data(t, e->data_id, e->resp_err);
    } else {
      st = handle_dat(t, e->src, e->opcode, e->resp, e->fwd_state, e->resp_err, e->data_id, e->be, e->data);
    }
    if (st) return st;
  }
  return 0;
}

/* Lost dirty line. Dirty data passed in a round with an error is thrown away, so the home
   takes SnpCleanInvalid to the holders that may keep a good copy of it. The coherent value stays
   theirs until they answer, because a holder left UC may store in the meantime. */
static void start_followup(txn_rec *t, uint32_t targets) {
  g_followups++;
  t->followup = 1;
  t->decided = 0;
  t->snp_fwd = 0;
  t->snp_sent = t->snp_resp = 0;
  memset(t->resp_state, 0, sizeof(t->resp_state));
  memset(t->resp_fwd_state, 0, sizeof(t->resp_fwd_state));
  memset(t->resp_beats, 0, sizeof(t->resp_beats));
  memset(t->resp_kind, 0, sizeof(t->resp_kind));
  t->snp_mask = 0;
  t->snp_dirty = 0;
  t->sent_valid = 0;
  t->err_seen = 0;
  snoop_set(t, targets, SNP_CLEAN_INVALID);
}

/* Every follow-up answer is in: dirty data returned without an error goes to memory, and the
   line otherwise falls back to memory. A dataless request then gets its Comp with NDERR. */
static void followup_step(txn_rec *t) {
  line_rec *L = t->L;
  if (t->decided || t->snp_resp != t->snp_targets) return;
  for (int i = 0; i < NUM_RN; i++)
    if ((t->snp_targets & (1u << i)) && (t->resp_kind[i] >= 3) && t->resp_beats[i] != 3) return;
  t->decided = 1;
  t->followup = 2;

  int write = t->snp_dirty && !t->fu_err && t->snp_mask;
  if (write) {
    for (int b = 0; b < 64; b++) t->wr_data[b] = ((t->snp_mask >> b) & 1) ? t->snp_data[b] : L->mem[b];
    t->wr_mask = t->snp_mask;
    t->wr_ptl = 0;
    memcpy(L->gold, t->wr_data, 64);
    add_exp(t, X_MEMWR, -1, 0, 0, 0, 0, 0);
  } else {
    memcpy(L->gold, L->mem, 64);
  }
  if (!t->flow) return;
  t->comp_err = RESPERR_NDERR;
  if (write) t->comp_after_write = 1;
  else add_exp(t, X_RSP, t->req.rn, RSP_COMP, t->comp_resp, RESPERR_NDERR, 0, 0);
}

/* A read that lost a dirty line, once R's CompAck and every snoop response are in. The targets
   are the holders the update would record other than R, and R when a forwarder sent it SC.
   After a broadcast those are the responders that kept a copy. */
static int read_followup(txn_rec *t) {
  line_rec *L = t->L;
  int r = t->req.rn;
  uint32_t rb = 1u << r;
  int q = t->q;
  int fwd_sc = q >= 0 && (t->resp_kind[q] == 2 || t->resp_kind[q] == 5) && t->resp_fwd_state[q] == RESP_SC;
  int st = L->sf_state, owner = L->sf_owner;
  uint32_t pres = L->sf_pres;
  uint32_t targets = 0;

  if (t->bcast) {
    for (int i = 0; i < NUM_RN; i++)
      if (((t->snp_targets >> i) & 1) && (t->resp_state[i] & 3) != RESP_I) targets |= 1u << i;
  } else {
    final_update(t);
    targets = L->sf_state == SF_I ? 0 : L->sf_pres & ~rb;
    L->sf_state = st; L->sf_owner = owner; L->sf_pres = pres;
  }
  if (fwd_sc) targets |= rb;
  if (!targets) return 0;
  t->fu_keep = !fwd_sc && t->r_resp != RESP_I && !t->r_from_mem;
  start_followup(t, targets);
  return 1;
}

/* Decide the rest of a read once every snoop response is in */
static void decide_read(txn_rec *t) {
  int op = t->req.opcode;
  int r = t->req.rn;
  if (t->decided || t->snp_resp != t->snp_targets) return;
  for (int i = 0; i < NUM_RN; i++)
    if ((t->snp_targets & (1u << i)) && (t->resp_kind[i] >= 3) && t->resp_beats[i] != 3) return;
  t->decided = 1;

  /* After a snoop error every snooped byte is bad, so R gets the line from the buffer after a
     home read, with DERR. Dirty data lost that way leaves the line to memory, except after a
     ReadUnique, whose R takes the dirty line as it is. */
  if (t->snp_err && t->snp_dirty && op != REQ_READ_UNIQUE) memcpy(t->L->gold, t->L->mem, 64);

  /* ReadUnique and broadcast reads: a full line from the buffer, partial data merged after a
     home read, and no data by DMT. A shared read writes dirty data to memory. */
  if (op == REQ_READ_UNIQUE || t->bcast) {
    int unique = op == REQ_READ_UNIQUE;
    t->r_resp = unique ? (t->snp_dirty ? RESP_UD_PD : RESP_UC) : op == REQ_READ_ONCE ? RESP_I : RESP_SC;
    if (t->snp_err || (t->snp_mask && t->snp_mask != FULL_MASK)) {
      t->after_hread = unique ? 1 : 2;
      add_exp(t, X_HREAD, -1, 0, 0, 0, 0, 0);
    } else if (t->snp_mask == FULL_MASK) {
      add_exp(t, X_CDATA, r, DAT_COMP_DATA, t->r_resp, RESPERR_OK, 0, 0);
      add_exp(t, X_CDATA, r, DAT_COMP_DATA, t->r_resp, RESPERR_OK, 1, 0);
      if (t->snp_dirty && !unique) {
        memcpy(t->wr_data, t->snp_data, 64);
        t->wr_mask = FULL_MASK;
        add_exp(t, X_MEMWR, -1, 0, 0, 0, 0, 0);
      }
    } else {
      add_exp(t, X_DMT, r, 0, t->r_resp, 0, 0, 0);
    }
    return;
  }

  int q = t->q;
  int kind = t->resp_kind[q];
  int fwd_resp = is_shared_read(op) ? RESP_SC : RESP_I;
  t->r_resp = fwd_resp;
  if ((kind == 1 || kind == 3) && t->snp_err) {
    /* no forward: R is served after a home read, and nothing snooped reaches memory */
    t->after_hread = 2;
    add_exp(t, X_HREAD, -1, 0, 0, 0, 0, 0);
  } else if (kind == 2 || kind == 5) {
    /* forwarded; dirty data passed to the home goes to memory */
    if (kind == 5 && resp_dirty(t->resp_state[q]) && !t->snp_err) {
      memcpy(t->wr_data, t->snp_data, 64);
      t->wr_mask = FULL_MASK;
      add_exp(t, X_MEMWR, -1, 0, 0, 0, 0, 0);
    }
  } else if (kind == 1) {
    /* Q kept no dirty data, so memory holds the line as ordered here. A UCE holder that keeps
       its copy after SnpOnceFwd may store before the data reaches R, so the value is taken now. */
    t->r_from_mem = 1;
    memcpy(t->r_mem, t->L->mem, 64);
    add_exp(t, X_DMT, r, 0, fwd_resp, 0, 0, 0);
  } else if (kind == 4 || (kind == 3 && t->snp_mask != FULL_MASK)) {
    t->after_hread = 2;
    add_exp(t, X_HREAD, -1, 0, 0, 0, 0, 0);
  } else if (kind == 3) {
    add_exp(t, X_CDATA, r, DAT_COMP_DATA, fwd_resp, RESPERR_OK, 0, 0);
    add_exp(t, X_CDATA, r, DAT_COMP_DATA, fwd_resp, RESPERR_OK, 1, 0);
    if (t->snp_dirty) {
      memcpy(t->wr_data, t->snp_data, 64);
      t->wr_mask = FULL_MASK;
      add_exp(t, X_MEMWR, -1, 0, 0, 0, 0, 0);
    }
  }
}

static void decide_binv(txn_rec *t) {
  if (t->decided || t->snp_resp != t->snp_sent) return;
  uint32_t need = t->snp_targets;
  if ((t->snp_sent & need) != need) return;
  for (int i = 0; i < NUM_RN; i++)
    if ((t->snp_sent & (1u << i)) && (t->resp_kind[i] >= 3) && t->resp_beats[i] != 3) return;
  t->decided = 1;
  if (t->snp_dirty && t->snp_err) {
    memcpy(t->L->gold, t->L->mem, 64);
  } else if (t->snp_dirty) {
    memcpy(t->wr_data, t->snp_data, 64);
    t->wr_mask = t->snp_mask;
    add_exp(t, X_MEMWR, -1, 0, 0, 0, 0, 0);
  }
}

/* The rest of a dataless request or write, once its snoop responses and write data are in.
   Dirty snooped data is written to memory before R's Comp. A write lays R's bytes over the
   coherent line, which then goes to memory with the union of R's and the snooped bytes. */
static void atomic_step(txn_rec *t);

static void decide_flow(txn_rec *t) {
  int r = t->req.rn;
  line_rec *L = t->L;
  if (t->flow >= FLOW_STASH_ONCE) {
    decide_stash(t);
    return;
  }
  if (t->flow == FLOW_ATOMIC) {
    atomic_step(t);
    return;
  }
  if (t->decided || t->snp_resp != t->snp_targets || t->owe_wdata) return;
  for (int i = 0; i < NUM_RN; i++)
    if ((t->snp_targets & (1u << i)) && (t->resp_kind[i] >= 3) && t->resp_beats[i] != 3) return;
  t->decided = 1;

  /* After a snoop error no snooped data reaches memory and R's Comp carries NDERR with its
     usual state. A WriteUnique writes nothing, so the line falls back to memory, as it does
     wherever returned dirty data is lost. */
  if (t->snp_err && t->snp_dirty && !t->followup &&
      (t->flow == FLOW_CLEAN_SHARED || t->flow == FLOW_CLEAN_UNIQUE)) {
    uint32_t holders = t->bcast ? ~0u : t->e_pres;
    start_followup(t, t->flow == FLOW_CLEAN_SHARED ? holders : 1u << r);
    return;
  }
  if (t->snp_err) {
    int wu = t->flow == FLOW_WRITE_UNIQUE_FULL || t->flow == FLOW_WRITE_UNIQUE_PTL;
    if (wu || t->snp_dirty || t->flow == FLOW_MAKE_INVALID) memcpy(L->gold, L->mem, 64);
    add_exp(t, X_RSP, r, RSP_COMP, t->flow == FLOW_CLEAN_UNIQUE || t->flow == FLOW_MAKE_UNIQUE ? RESP_UC : RESP_I,
            RESPERR_NDERR, 0, 0);
    return;
  }

  switch (t->flow) {
    case FLOW_CLEAN_UNIQUE:
    case FLOW_CLEAN_SHARED:
    case FLOW_CLEAN_INVALID:
      if (t->snp_dirty && t->snp_mask) {
        memcpy(t->wr_data, t->snp_data, 64);
        t->wr_mask = t->snp_mask;
        add_exp(t, X_MEMWR, -1, 0, 0, 0, 0, 0);
        t->comp_after_write = 1;
      } else {
        add_exp(t, X_RSP, r, RSP_COMP, t->comp_resp, t->comp_err, 0, 0);
      }
      break;
    case FLOW_MAKE_UNIQUE:
      add_exp(t, X_RSP, r, RSP_COMP, RESP_UC, RESPERR_OK, 0, 0);
      break;
    case FLOW_MAKE_INVALID:
      /* A holder may store until the snoop reaches it, and every copy is gone once all have
         answered, so only now does the line fall back to memory */
      memcpy(L->gold, L->mem, 64);
      add_exp(t, X_RSP, r, RSP_COMP, RESP_I, RESPERR_OK, 0, 0);
      break;
    case FLOW_WRITE_NO_SNP:
    case FLOW_WRITE_UNIQUE_FULL:
    case FLOW_WRITE_UNIQUE_PTL:
      if (t->wdata_err) {
        add_exp(t, X_RSP, r, RSP_COMP, RESP_I, RESPERR_NDERR, 0, 0);
        break;
      }
      if (t->flow == FLOW_WRITE_NO_SNP && t->req.excl && t->excl_result != RESPERR_EXOK) {
        add_exp(t, X_RSP, r, RSP_COMP, RESP_I, RESPERR_OK, 0, 0);
        break;
      }
      for (int b = 0; b < 64; b++)
        if ((t->req_mask >> b) & 1) L->gold[b] = t->req_data[b];
      memcpy(t->wr_data, L->gold, 64);
      t->wr_mask = t->req_mask | (t->flow == FLOW_WRITE_NO_SNP ? 0 : t->snp_mask);
      t->wr_ptl = t->wr_mask == FULL_MASK && t->req_mask != FULL_MASK && t->snp_mask != FULL_MASK;
      if (t->wr_mask) {
        add_exp(t, X_MEMWR, -1, 0, 0, 0, 0, 0);
        t->comp_after_write = 1;
      } else {
        add_exp(t, X_RSP, r, RSP_COMP, RESP_I, t->comp_err, 0, 0);
      }
      break;
    default:
      break;
  }
}

/* ------------------------------------------------------------------ */
/* Stash */

/* Target of a stash request: one of the requesters other than R, or -1 */
static int stash_target(const pend_req *p) {
  int tr = p->stash_valid ? rn_of(p->stash_nid) : -1;
  return tr == p->rn ? -1 : tr;
}

/* Lookup write of a read by the target, which is what a stash writes */
static void lookup_write_as(txn_rec *t, int who, int op) {
  pend_req saved = t->req;
  int flow = t->flow;
  t->req.rn = who;
  t->req.opcode = op;
  t->req.excl = 0;
  t->flow = 0;
  lookup_write(t);
  t->req = saved;
  t->flow = flow;
}

static void stash_serialize(txn_rec *t) {
  line_rec *L = t->L;
  int op = t->req.opcode;
  int r = t->req.rn;
  int tr = t->bcast ? -1 : stash_target(&t->req);
  uint32_t P = t->bcast ? ~(1u << r) : L->sf_pres & ~(1u << r);

  t->stash_t = tr;
  t->stash_pull = -1;
  t->stash_r_src = t->req.src;
  t->stash_r_txn = t->req.txn;
  t->old_state = L->sf_state;
  t->old_owner = L->sf_owner;
  t->old_pres = L->sf_pres;

  if (op == REQ_WRITE_UNIQUE_FULL_STASH) {
    t->owe_wdata = 1;
    add_exp(t, X_RSP, r, RSP_DBID_RESP, -1, RESPERR_OK, 0, 0);
    if (tr < 0) {
      t->flow = FLOW_WRITE_UNIQUE_FULL;
      t->wr_snoops = P;
      if (!t->bcast) lookup_write(t);
      return;
    }
    t->flow = FLOW_STASH_WRITE;
    t->wr_snoops = P | (1u << tr);
    lookup_write_as(t, tr, REQ_READ_UNIQUE);
    return;
  }

  /* StashOnce: nothing moves without a valid target or when the target is already recorded */
  if (tr < 0 || (L->sf_state != SF_I && ((L->sf_pres >> tr) & 1))) {
    t->flow = FLOW_STASH_ONCE;
    add_exp(t, X_RSP, r, RSP_COMP, RESP_I, RESPERR_OK, 0, 0);
    t->decided = 1;
    if (!t->bcast) lookup_write(t);
    return;
  }
  t->flow = FLOW_STASH_SNOOP;
  t->snp_op = op == REQ_STASH_ONCE_SHARED ? SNP_STASH_SHARED : SNP_STASH_UNIQUE;
  t->snp_targets = 1u << tr;
  add_exp(t, X_SNP, tr, t->snp_op, 0, 0, 0, 0);
  lookup_write_as(t, tr, op == REQ_STASH_ONCE_SHARED ? REQ_READ_SHARED : REQ_READ_UNIQUE);
}

/* R's data is in without an error: SnpMakeInvalidStash to T, whether or not it is recorded,
   and SnpMakeInvalid to the rest of P */
static void stash_write_snoops(txn_rec *t) {
  t->snp_op = SNP_MAKE_INVALID;
  t->snp_targets = t->wr_snoops;
  for (int i = 0; i < NUM_RN; i++)
    if (t->snp_targets & (1u << i))
      add_exp(t, X_SNP, i, i == t->stash_t ? SNP_MAKE_INVALID_STASH : SNP_MAKE_INVALID, 0, 0, 0, 0);
}

/* The target pulled a StashOnce. The transaction becomes the read the target would have made,
   judged against the entry as it was before the stash's lookup, on TxnID = the home ID. */
static void stash_become_read(txn_rec *t) {
  line_rec *L = t->L;
  int tr = t->stash_t;
  int kept_state = L->sf_state, kept_owner = L->sf_owner;
  uint32_t kept_pres = L->sf_pres;

  t->req.opcode = t->req.opcode == REQ_STASH_ONCE_SHARED ? REQ_READ_SHARED : REQ_READ_UNIQUE;
  t->req.rn = tr;
  t->req.src = g_base + tr;
  t->req.txn = t->id;
  t->req.excl = 0;
  t->flow = 0;
  t->stash_read = 1;
  t->snp_op = t->snp_fwd = 0;
  t->snp_targets = t->snp_sent = t->snp_resp = 0;
  memset(t->resp_state, 0, sizeof(t->resp_state));
  memset(t->resp_fwd_state, 0, sizeof(t->resp_fwd_state));
  memset(t->resp_beats, 0, sizeof(t->resp_beats));
  memset(t->resp_kind, 0, sizeof(t->resp_kind));
  t->snp_mask = 0;
  t->snp_dirty = 0;
  t->decided = 0;

  L->sf_state = t->old_state; L->sf_owner = t->old_owner; L->sf_pres = t->old_pres;
  serialize(t);
  if (L->sf_state != kept_state || L->sf_pres != kept_pres || (L->sf_state >= SF_O && L->sf_owner != kept_owner)) {
    fprintf(stderr, "model: stash on ID %d wrote a lookup entry that differs from the read by its target\n", t->id);
    abort();
  }
}

static void decide_stash(txn_rec *t) {
  int r = t->req.rn;
  int tr = t->stash_t;
  line_rec *L = t->L;
  if (t->decided || t->flow == FLOW_STASH_ONCE || t->snp_resp != t->snp_targets || t->owe_wdata) return;

  /* Bad write data: no snoop, nothing written, and the entry goes back as it was */
  if (t->flow == FLOW_STASH_WRITE && t->wdata_err) {
    t->decided = 1;
    add_exp(t, X_RSP, r, RSP_COMP, RESP_I, RESPERR_NDERR, 0, 0);
    return;
  }
  t->stash_pull = (t->pull_mask >> tr) & 1;

  if (t->flow == FLOW_STASH_WRITE) {
    /* Every other copy is gone, so R's full line is the coherent value */
    t->decided = 1;
    for (int b = 0; b < 64; b++)
      if ((t->req_mask >> b) & 1) L->gold[b] = t->req_data[b];
    t->comp_resp = RESP_I;
    t->comp_err = (t->stash_err || t->snp_err) ? RESPERR_NDERR : RESPERR_OK;
    if (t->stash_pull) {
      t->r_resp = RESP_UD_PD;
      t->r_from_mem = 0;
      t->owe_compack = 1;
      add_exp(t, X_CDATA, tr, DAT_COMP_DATA, RESP_UD_PD, RESPERR_OK, 0, 0);
      add_exp(t, X_CDATA, tr, DAT_COMP_DATA, RESP_UD_PD, RESPERR_OK, 1, 0);
    } else if (t->stash_err || t->snp_err) {
      /* as WriteUniqueFull after a snoop error: nothing is written and every copy is gone */
      memcpy(L->gold, L->mem, 64);
      add_exp(t, X_RSP, r, RSP_COMP, RESP_I, RESPERR_NDERR, 0, 0);
    } else {
      memcpy(t->wr_data, L->gold, 64);
      t->wr_mask = t->req_mask;
      t->comp_after_write = 1;
      add_exp(t, X_MEMWR, -1, 0, 0, 0, 0, 0);
    }
    return;
  }

  add_exp(t, X_RSP, r, RSP_COMP, RESP_I, t->stash_err ? RESPERR_NDERR : RESPERR_OK, 0, 0);
  if (t->stash_pull) stash_become_read(t);
  else t->decided = 1;
}

/* Expected CompData of a stash at its target, asked when the last beat arrives */
int cm_rn_stash_read(int r, int id, int *e_resp, int *e_err0, int *e_err1, svBitVecVal *e_d0, svBitVecVal *e_d1) {
  txn_rec *t = (id >= 0 && id < NUM_REQ_ID) ? &g_txn[id] : 0;
  if (!t || !t->active || !t->bound || t->stash_t != r || t->stash_pull != 1 ||
      !(t->stash_read || t->flow == FLOW_STASH_WRITE))
    return fail("requester %d took stash data on home ID %d, which delivers no stash to it", r, id);
  *e_resp = t->r_resp;
  *e_err0 = t->r_beat_err[0];
  *e_err1 = t->r_beat_err[1];
  const uint8_t *src_data = t->r_from_mem ? t->r_mem : t->L->gold;
  bytes_to_bits(src_data, e_d0);
  bytes_to_bits(src_data + 32, e_d1);
  g_checks++;
  return 0;
}

/* Far atomics. The ALU works on the coherent value once every snoop has been answered, which
   is when no copy is left that could still change it. */
static uint64_t le_get(const uint8_t *p, int n) {
  uint64_t v = 0;
  for (int i = n - 1; i >= 0; i--) v = (v << 8) | p[i];
  return v;
}

static int64_t sign_extend(uint64_t v, int n) {
  int shift = 64 - 8 * n;
  return (int64_t)(v << shift) >> shift;
}

static uint64_t atomic_alu(int alu, uint64_t mem, uint64_t opnd, int n) {
  uint64_t width = n == 8 ? ~0ULL : (1ULL << (8 * n)) - 1;
  switch (alu) {
    case 0: return (mem + opnd) & width;
    case 1: return mem & ~opnd;
    case 2: return mem ^ opnd;
    case 3: return mem | opnd;
    case 4: return sign_extend(mem, n) > sign_extend(opnd, n) ? mem : opnd;
    case 5: return sign_extend(mem, n) < sign_extend(opnd, n) ? mem : opnd;
    case 6: return mem > opnd ? mem : opnd;
    default: return mem < opnd ? mem : opnd;
  }
}

static void atomic_apply(txn_rec *t) {
  line_rec *L = t->L;
  int op = t->req.opcode;
  int bytes = 1 << t->req.size;
  int off = (int)(t->req.addr & 63);
  int target = op == REQ_ATOMIC_COMPARE ? bytes / 2 : bytes;
  int line_err = t->hread_err || t->snp_err;
  int opnd_err = t->wdata_err;
  int apply = !line_err && !opnd_err;
  int err = line_err ? RESPERR_DERR : opnd_err ? RESPERR_NDERR : RESPERR_OK;
  uint8_t opnd[64], value[32];

  /* operand bytes whose BE was clear count as zero */
  for (int b = 0; b < 64; b++) opnd[b] = ((t->req_mask >> b) & 1) ? t->req_data[b] : 0;
  if (op == REQ_ATOMIC_COMPARE) {
    memcpy(value, opnd + off + target, target);
    if (memcmp(L->gold + off, opnd + off, target) != 0) apply = 0;
  } else if (op == REQ_ATOMIC_SWAP) {
    memcpy(value, opnd + off, target);
  } else {
    uint64_t v = atomic_alu(op & 7, le_get(L->gold + off, target), le_get(opnd + off, target), target);
    for (int i = 0; i < target; i++) value[i] = (uint8_t)(v >> (8 * i));
  }

  memset(t->atom_old, 0, 64);
  t->atom_target = (target == 64 ? FULL_MASK : ((1ULL << target) - 1)) << off;
  if (!line_err && !opnd_err) memcpy(t->atom_old + off, L->gold + off, target);
  if (apply) memcpy(L->gold + off, value, target);

  /* after a home read error only the snooped dirty bytes are known good, and after a snoop
     error nothing is */
  memcpy(t->wr_data, L->gold, 64);
  t->wr_mask = !line_err ? FULL_MASK : (t->snp_dirty && !t->snp_err) ? t->snp_mask : 0;
  t->comp_resp = RESP_I;
  t->comp_err = err == RESPERR_OK ? RESPERR_OK : RESPERR_NDERR;
  if (op <= REQ_ATOMIC_STORE_LAST) {
    if (t->wr_mask) t->comp_after_write = 1;
    else add_exp(t, X_RSP, t->req.rn, RSP_COMP, RESP_I, t->comp_err, 0, 0);
  } else {
    add_exp(t, X_CDATA, t->req.rn, DAT_COMP_DATA, RESP_I, err, 0, 0);
    add_exp(t, X_CDATA, t->req.rn, DAT_COMP_DATA, RESP_I, err, 1, 0);
  }
  if (t->wr_mask) add_exp(t, X_MEMWR, -1, 0, 0, 0, 0, 0);
}

static void atomic_step(txn_rec *t) {
  if (t->decided) return;
  if (!t->atom_line_asked) {
    if (t->snp_resp != t->snp_targets) return;
    for (int i = 0; i < NUM_RN; i++)
      if ((t->snp_targets & (1u << i)) && (t->resp_kind[i] >= 3) && t->resp_beats[i] != 3) return;
    t->atom_line_asked = 1;
    /* a snoop error makes the line bad without a home read, and the dirty data it carried is lost */
    if (t->snp_err) {
      if (t->snp_dirty) memcpy(t->L->gold, t->L->mem, 64);
      t->atom_line_ready = 1;
    } else if (t->snp_mask == FULL_MASK) {
      t->atom_line_ready = 1;
    } else {
      t->after_hread = 3;
      add_exp(t, X_HREAD, -1, 0, 0, 0, 0, 0);
    }
  }
  if (!t->atom_line_ready || t->owe_wdata) return;
  t->decided = 1;
  atomic_apply(t);
  g_checks++;
}

/* A snoop response or snoop data beat carried an error. Each answer with an error is counted
   once, by the request as it was sent. */
static int snoop_error(txn_rec *t, int r) {
  if (!((t->err_seen >> r) & 1)) {
    t->err_seen |= 1u << r;
    g_errs[ERRS_SNOOP][t->binv ? 128 : t->orig_op & 127]++;
  }
  /* An error in the follow-up is a snoop error of its own round and keeps that round's data out
     of memory */
  if (t->followup == 1) {
    if (!t->fu_err) log_error(ERR_SNOOP, -1, -1, t->line << 6, -1);
    t->fu_err = 1;
    return 0;
  }
  /* The target's answer to a stash snoop: logged, its DataPull honoured, and R's response NDERR */
  if (!t->binv && t->flow >= FLOW_STASH_SNOOP && r == t->stash_t && !t->stash_err) {
    log_error(ERR_SNOOP, 2, g_base + r, t->line << 6, t->id);
    t->stash_err = 1;
    return 0;
  }
  /* Another holder of a WriteUniqueFullStash: SnpMakeInvalid is answered without data, and
     the outcome is that of WriteUniqueFull after a snoop error, a pull still taking R's line */
  if (!t->binv && t->flow == FLOW_STASH_WRITE) {
    if (!t->snp_err && !t->stash_err) log_error(ERR_SNOOP, UNIT_SNOOP, g_base + r, t->line << 6, t->id);
    else if (g_log_valid && g_log_overflow == 0) g_log_overflow = -1;
    t->snp_err = 1;
    return 0;
  }
  if (!t->snp_err) log_error(ERR_SNOOP, -1, -1, t->line << 6, -1);
  else if (g_log_valid && g_log_overflow == 0) g_log_overflow = -1;
  t->snp_err = 1;
  return 0;
}

static int handle_snp(txn_rec *t, int r, int opcode, int fwd_nid, int fwd_txn,
                      int *e_opcode, int *e_fwd_nid, int *e_fwd_txn) {
  *e_opcode = opcode;
  *e_fwd_nid = fwd_nid;
  *e_fwd_txn = fwd_txn;
  uint32_t rb = 1u << r;
  if (t->binv) {
    if (t->snp_sent & rb) return fail("back-invalidation ID %d snooped requester %d twice", t->id, r);
    if (!(t->snp_allowed & rb))
      return fail("back-invalidation ID %d snooped requester %d, which the filter never recorded for line 0x%llx (recorded 0x%08x)",
                  t->id, r, (unsigned long long)t->line, t->snp_allowed);
    *e_opcode = SNP_CLEAN_INVALID;
    t->snp_sent |= rb;
    g_checks++;
    return 0;
  }
  if (!t->bound) {
    if (t->nrec >= MAX_REC) return fail("model record overflow on ID %d", t->id);
    rec_ev *e = &t->rec[t->nrec++];
    memset(e, 0, sizeof(*e));
    e->kind = EV_SNP; e->src = r; e->opcode = opcode; e->fwd_nid = fwd_nid; e->fwd_txn = fwd_txn;
    return 0;
  }
  int i = find_exp(t, X_SNP, r, -1);
  if (i < 0)
    return fail("home ID %d sent snoop 0x%02x to requester %d on line 0x%llx, but the expected targets are 0x%08x (already sent 0x%08x, filter entry %s owner %d presence 0x%08x, request %s from requester %d)",
                t->id, opcode, r, (unsigned long long)t->line, t->snp_targets, t->snp_sent,
                sf_name[t->e_state], t->e_owner, t->e_pres, op_name(t->req.opcode), t->req.rn);
  *e_opcode = t->exp[i].opcode;
  if (t->exp[i].fwd) {
    *e_fwd_nid = t->req.src;
    *e_fwd_txn = t->req.txn;
  }
  del_exp(t, i);
  t->snp_sent |= rb;
  g_checks++;
  return 0;
}

/* Requester's snoop response state must match its cache, and its data the coherent value */
static const uint8_t *sent_value(txn_rec *t, int r) {
  return ((t->sent_valid >> r) & 1) ? t->sent_gold[r] : t->L->gold;
}

static int check_snoop_data(txn_rec *t, int r, uint32_t be, int beat, const uint8_t *data) {
  const uint8_t *gold = sent_value(t, r);
  for (int b = 0; b < 32; b++)
    if ((be >> b) & 1) {
      int idx = beat * 32 + b;
      if (data[b] != gold[idx])
        return fail("requester %d returned byte %d of line 0x%llx as 0x%02x, coherent value 0x%02x",
                    r, idx, (unsigned long long)t->line, data[b], gold[idx]);
    }
  return 0;
}

static int handle_rsp(txn_rec *t, int r, int opcode, int resp, int fwd_state, int resp_err) {
  uint32_t rb = 1u << r;
  if (!t->bound && !t->binv) {
    if (t->nrec >= MAX_REC) return fail("model record overflow on ID %d", t->id);
    rec_ev *e = &t->rec[t->nrec++];
    memset(e, 0, sizeof(*e));
    e->kind = EV_RSP; e->src = r; e->opcode = opcode; e->resp = resp; e->fwd_state = fwd_state;
    e->resp_err = resp_err;
    return 0;
  }
  if (!(t->snp_sent & rb) || (t->snp_resp & rb))
    return fail("snoop response from requester %d on ID %d, which has no snoop outstanding to it", r, t->id);
  t->snp_resp |= rb;
  t->resp_state[r] = resp;
  t->resp_fwd_state[r] = fwd_state;
  t->resp_kind[r] = opcode == RSP_SNP_RESP_FWDED ? 2 : 1;
  if (opcode == RSP_SNP_RESP_FWDED)
    cover(COV_MEET, t->owe_compack ? MEET_FWD_BEFORE_ACK : MEET_ACK_BEFORE_FWD, 0, 0);
  if (resp_err != RESPERR_OK && snoop_error(t, r)) return 1;
  if (t->followup == 1) followup_step(t);
  else if (t->binv) decide_binv(t); else if (t->flow) decide_flow(t); else decide_read(t);
  return try_complete(t);
}

static int handle_dat(txn_rec *t, int r, int opcode, int resp, int fwd_state, int resp_err,
                      int data_id, uint32_t be, const uint8_t *data) {
  uint32_t rb = 1u << r;
  if (!t->bound && !t->binv) {
    if (t->nrec >= MAX_REC) return fail("model record overflow on ID %d", t->id);
    rec_ev *e = &t->rec[t->nrec++];
    memset(e, 0, sizeof(*e));
    e->kind = EV_DAT; e->src = r; e->opcode = opcode; e->resp = resp; e->fwd_state = fwd_state;
    e->resp_err = resp_err; e->data_id = data_id; e->be = be;
    memcpy(e->data, data, 32);
    return 0;
  }
  /* A beat from a node that was not snooped, one after the node's answer, or a second beat of
     one DataID is a stray: dropped before the merge, not counted, and logged */
  if (!(t->snp_sent & rb) || (t->snp_resp & rb) || (t->resp_beats[r] & (1 << data_id)))
    return unexpected_dat(g_base + r, t->id, opcode);
  if (check_snoop_data(t, r, be, data_id, data)) return 1;
  t->resp_beats[r] |= 1 << data_id;
  t->resp_state[r] = resp;
  t->resp_fwd_state[r] = fwd_state;
  t->resp_kind[r] = opcode == DAT_SNP_RESP_DATA_PTL ? 4 : opcode == DAT_SNP_RESP_DATA_FWDED ? 5 : 3;
  if (resp_err != RESPERR_OK && snoop_error(t, r)) return 1;
  for (int b = 0; b < 32; b++)
    if ((be >> b) & 1) {
      t->snp_data[data_id * 32 + b] = data[b];
      t->snp_mask |= 1ULL << (data_id * 32 + b);
    }
  if (resp_dirty(resp)) t->snp_dirty = 1;
  if (t->resp_beats[r] == 3) {
    t->snp_resp |= rb;
    if (t->followup == 1) followup_step(t);
    else if (t->binv) decide_binv(t); else if (t->flow) decide_flow(t); else decide_read(t);
  }
  return try_complete(t);
}

/* ------------------------------------------------------------------ */
/* Home outputs */

/* RetToSrc of the snoop that cm_txsnp took last. A snoop seen before its request was known
   keeps the bit for the check at binding. */
int cm_txsnp_ret_to_src(int txn, int opcode, int ret_to_src) {
  if (txn < 0 || txn >= NUM_ID || !g_txn[txn].active) return fail("RetToSrc of a snoop on ID %d with no transaction", txn);
  txn_rec *t = &g_txn[txn];
  if (!t->bound && !t->binv) {
    if (t->nrec == 0 || t->rec[t->nrec - 1].kind != EV_SNP)
      return fail("RetToSrc of snoop 0x%02x on ID %d, which the model did not record", opcode, txn);
    t->rec[t->nrec - 1].ret_to_src = ret_to_src + 1;
    return 0;
  }
  return check_ret_to_src(t, opcode, ret_to_src != 0);
}

int cm_txsnp(int tgt, int txn, int opcode, long long line, int fwd_nid, int fwd_txn,
             int *e_opcode, int *e_fwd_nid, int *e_fwd_txn) {
  int r = rn_of(tgt);
  int st;
  *e_opcode = opcode; *e_fwd_nid = fwd_nid; *e_fwd_txn = fwd_txn;
  if (r < 0) return fail("snoop to node 0x%02x, which is not a requester", tgt);
  if (txn >= NUM_ID) return fail("snoop with TxnID %d outside the ID space", txn);
  txn_rec *t = &g_txn[txn];
  if (!t->active) {
    t = start_txn(txn, (uint64_t)line, &st);
    if (!t) return st;
    if (t->binv) {
      line_rec *L = t->L;
      /* An update that emptied the entry is dropped when the line was chosen as a victim
         first, so the slot may still work from the entry as written at the last lookup */
      if (L->sf_state == SF_I && !L->lookup_pres)
        return fail("back-invalidation ID %d of line 0x%llx, which the filter does not hold", txn,
                    (unsigned long long)line);
      t->bound = 1;
      t->snp_targets = L->sf_pres;
      t->snp_allowed = L->sf_pres | L->lookup_pres;
      L->sf_state = SF_I; L->sf_pres = 0; L->sf_owner = 0; L->lookup_pres = 0;
    } else if (opcode == SNP_SHARED_FWD || opcode == SNP_CLEAN_FWD || opcode == SNP_ONCE_FWD ||
               opcode == SNP_NOT_SHARED_DIRTY_FWD || opcode == SNP_UNIQUE_FWD) {
      if (bind_txn(t, fwd_nid, fwd_txn)) return 1;
    } else {
      /* Requests on one line run in acceptance order, so a snoop that names no requester
         belongs to the oldest legal request waiting for the line. Reads keep binding on
         their data as before; the other classes bind here, which also checks the order. */
      pend_req *p = oldest_pend((uint64_t)line);
      if (p && (is_new_class(p->opcode) || is_stash(p->opcode)) && bind_txn(t, p->src, p->txn)) return 1;
    }
  } else if (t->line != (uint64_t)line) {
    return fail("home ID %d snooped line 0x%llx while working on line 0x%llx", txn,
                (unsigned long long)line, (unsigned long long)t->line);
  }
  st = handle_snp(t, r, opcode, fwd_nid, fwd_txn, e_opcode, e_fwd_nid, e_fwd_txn);
  if (st) return st;
  return try_complete(t);
}

/* A broadcast read writes the dirty data it snooped before R's CompData, which is the first
   message that names R. Its snoops went to every requester but R, so the write goes to the oldest
   request waiting for the line from a requester it did not snoop. The oldest request of all can
   be an earlier one that was retried, whose RetryAck is still queued behind withheld TXRSP
   credits. */
static int bind_for_write(txn_rec *t) {
  if (t->bound || t->binv) return 0;
  uint32_t snooped = 0;
  for (int i = 0; i < t->nrec; i++)
    if (t->rec[i].kind == EV_SNP) snooped |= 1u << t->rec[i].src;
  pend_req *p = 0;
  for (int i = 0; i < 4096; i++) {
    pend_req *c = &g_pend[i];
    if (c->used && !c->error && c->line == t->line && c->rn >= 0 && !((snooped >> c->rn) & 1) &&
        (!p || c->seq < p->seq))
      p = c;
  }
  if (!p) return fail("memory write on ID %d (line 0x%llx) with no request waiting for the line from a requester it did not snoop (snooped 0x%08x)",
                      t->id, (unsigned long long)t->line, snooped);
  return bind_txn(t, p->src, p->txn);
}

int cm_txreq(int tgt, int txn, int opcode, long long addr, int return_nid, int return_txn, int return_resp,
             int *e_return_nid, int *e_return_txn, int *e_return_resp) {
  int st;
  *e_return_nid = return_nid; *e_return_txn = return_txn; *e_return_resp = return_resp;
  if (tgt != g_sn) return fail("TXREQ to node 0x%02x, expected the subordinate 0x%02x", tgt, g_sn);
  if (txn >= NUM_ID) return fail("TXREQ with TxnID %d outside the ID space", txn);
  uint64_t line = (uint64_t)addr >> 6;
  txn_rec *t = &g_txn[txn];
  if (opcode == REQ_READ_NO_SNP) {
    if (!t->active) {
      pend_req *p = oldest_pend(line);
      if (return_nid == g_home && !(p && is_atomic(p->opcode)))
        return fail("home read to the buffer on ID %d with no transaction in progress", txn);
      t = start_txn(txn, line, &st);
      if (!t) return st;
      if (return_nid == g_home) {
        if (bind_txn(t, p->src, p->txn)) return 1;
      } else if (bind_txn(t, return_nid, return_txn)) {
        return 1;
      }
    } else if (!t->bound) {
      if (return_nid == g_home) {
        if (t->line != line)
          return fail("home read on ID %d for line 0x%llx, transaction is on line 0x%llx", txn,
                      (unsigned long long)line, (unsigned long long)t->line);
        if (t->nrec >= MAX_REC) return fail("model record overflow on ID %d", t->id);
        rec_ev *e = &t->rec[t->nrec++];
        memset(e, 0, sizeof(*e));
        e->kind = EV_HREAD;
        *e_return_txn = txn;
        return 0;
      }
      if (bind_txn(t, return_nid, return_txn)) return 1;
    }
    if (t->line != line)
      return fail("ReadNoSnp on ID %d for line 0x%llx, transaction is on line 0x%llx", txn,
                  (unsigned long long)line, (unsigned long long)t->line);
    int i = find_exp(t, X_DMT, -1, -1);
    int h = find_exp(t, X_HREAD, -1, -1);
    if (return_nid == g_home && h >= 0) {
      *e_return_txn = txn;
      if (home_read(t)) return 1;
    } else if (return_nid != g_home && i >= 0) {
      *e_return_nid = t->req.src;
      *e_return_txn = t->req.txn;
      *e_return_resp = t->exp[i].resp;
      del_exp(t, i);
    } else {
      return fail("ReadNoSnp on ID %d (line 0x%llx, return node 0x%02x) not expected: request %s from requester %d, filter entry %s owner %d presence 0x%08x",
                  txn, (unsigned long long)line, return_nid, op_name(t->req.opcode), t->req.rn,
                  sf_name[t->e_state], t->e_owner, t->e_pres);
    }
    g_checks++;
    return try_complete(t);
  }
  if (opcode == REQ_WRITE_NO_SNP_FULL || opcode == REQ_WRITE_NO_SNP_PTL) {
    if (!t->active) return fail("memory write on ID %d with no transaction in progress", txn);
    if (t->line != line)
      return fail("memory write on ID %d for line 0x%llx, transaction is on line 0x%llx", txn,
                  (unsigned long long)line, (unsigned long long)t->line);
    if (bind_for_write(t)) return 1;
    int i = find_exp(t, X_MEMWR, -1, -1);
    if (i < 0) return fail("memory write on ID %d (line 0x%llx) not expected", txn, (unsigned long long)line);
    int want = (t->wr_mask == FULL_MASK && !t->wr_ptl) ? REQ_WRITE_NO_SNP_FULL : REQ_WRITE_NO_SNP_PTL;
    if (opcode != want)
      return fail("memory write opcode on ID %d: expected 0x%02x seen 0x%02x (byte mask 0x%016llx)", txn,
                  want, opcode, (unsigned long long)t->wr_mask);
    del_exp(t, i);
    t->owe_sub_dbid = 1;
    t->wr_issued = 1;
    g_checks++;
    return 0;
  }
  return fail("TXREQ opcode 0x%02x on ID %d is not one the home sends", opcode, txn);
}

/* Error responses and retry traffic from the ingress */
static int ingress_rsp(int r, int tgt, int txn, int opcode, int resp_err, int dbid, int pcrd_type, int part,
                       int *e_opcode, int *e_resp_err, int *e_resp, int *e_dbid, int *e_pcrd, int *e_part) {
  if (opcode == RSP_PCRD_GRANT) {
    if (r < 0) return fail("PCrdGrant to node 0x%02x, which is not a requester", tgt);
    int c = pcrd_type & 3;
    int n = g_nretry[r][c];
    int k = -1;
    for (int i = 0; i < n; i++) if (g_retry[r][c][i].part == part) { k = i; break; }
    if (k < 0) return fail("PCrdGrant to requester %d for class %d partition %d, with no retry of it waiting", r, c, part);
    long wait = g_grants[c] - g_retry[r][c][k].stamp;
    if (wait > g_wait_worst[c]) g_wait_worst[c] = wait;
    g_wait_count[c]++;
    for (int i = k; i + 1 < n; i++) g_retry[r][c][i] = g_retry[r][c][i + 1];
    g_nretry[r][c]--;
    g_grants[c]++;
    g_credit[r][c][part & 15]++;
    g_checks++;
    return 0;
  }
  pend_req *p = find_pend(tgt, txn);
  if (opcode == RSP_RETRY_ACK) {
    if (!p) return fail("RetryAck to node 0x%02x TxnID 0x%03x with no request waiting", tgt, txn);
    if (p->error) return fail("RetryAck to node 0x%02x TxnID 0x%03x, a malformed request that must get an error response", tgt, txn);
    if (!p->allow_retry) return fail("RetryAck to node 0x%02x TxnID 0x%03x, a credited request that must be accepted", tgt, txn);
    int c = req_class(p->qos);
    *e_pcrd = c;
    *e_part = p->part;
    for (int o = 0; o < NUM_RN; o++)
      for (int i = 0; i < g_nretry[o][c]; i++)
        if (g_retry[o][c][i].part == p->part) { cover(COV_MEET, MEET_ARRIVAL_RETRIED, 0, 0); o = NUM_RN; break; }
    if (g_nretry[r][c] < RETRY_DEPTH) {
      retry_ent *e = &g_retry[r][c][g_nretry[r][c]++];
      e->part = p->part;
      e->stamp = g_grants[c];
    } else {
      g_retry_overflow++;
      cover(COV_MEET, MEET_RETRY_OVERFLOW, 0, 0);
      log_error(ERR_RETRY_OVERFLOW, UNIT_INGRESS, p->src, p->addr, p->txn);
    }
    p->used = 0;
    g_checks++;
    return 0;
  }
  /* error response on the sink DBID */
  if (!p) return fail("error response 0x%02x to node 0x%02x TxnID 0x%03x with no request waiting", opcode, tgt, txn);
  if (!p->error)
    return fail("error response 0x%02x to node 0x%02x TxnID 0x%03x (%s, size %d, addr 0x%llx), a legal request",
                opcode, tgt, txn, op_name(p->opcode), p->size, (unsigned long long)p->addr);
  *e_dbid = SINK_DBID;
  *e_resp_err = g_err_resperr_other;
  if (is_read(p->opcode)) return fail("error response for read node 0x%02x TxnID 0x%03x must be CompData, seen RSP opcode 0x%02x", tgt, txn, opcode);
  if (atomic_with_data(p->opcode)) {
    if (p->err_stage != 0) return fail("second error RSP 0x%02x to node 0x%02x TxnID 0x%03x for an atomic", opcode, tgt, txn);
    *e_opcode = RSP_DBID_RESP;
    *e_resp_err = resp_err;
    *e_resp = RESP_I;
    p->err_stage = 1;
    g_checks++;
    return 0;
  }
  *e_opcode = is_write_shape(p->opcode) ? RSP_COMP_DBID_RESP : RSP_COMP;
  *e_resp = RESP_I;
  if (*e_opcode != opcode)
    return fail("error response to node 0x%02x TxnID 0x%03x for opcode 0x%02x (error code %d): expected RSP opcode 0x%02x seen 0x%02x",
                tgt, txn, p->opcode, p->error, *e_opcode, opcode);
  p->used = 0;
  g_checks++;
  return 0;
}

int cm_txrsp(int tgt, int txn, int opcode, int resp_err, int resp, int dbid, int pcrd_type, int part,
             int *e_opcode, int *e_resp_err, int *e_resp, int *e_dbid, int *e_pcrd, int *e_part) {
  int st;
  int r = rn_of(tgt);
  *e_opcode = opcode; *e_resp_err = resp_err; *e_resp = resp; *e_dbid = dbid;
  *e_pcrd = pcrd_type; *e_part = part;
  if (opcode == RSP_RETRY_ACK || opcode == RSP_PCRD_GRANT || dbid == SINK_DBID)
    return ingress_rsp(r, tgt, txn, opcode, resp_err, dbid, pcrd_type, part,
                       e_opcode, e_resp_err, e_resp, e_dbid, e_pcrd, e_part);
  if (r < 0) return fail("TXRSP opcode 0x%02x to node 0x%02x, which is not a requester", opcode, tgt);
  if (dbid >= NUM_REQ_ID) return fail("TXRSP opcode 0x%02x to requester %d carries DBID %d outside the request IDs", opcode, r, dbid);
  txn_rec *t = &g_txn[dbid];
  int stash_r = t->active && t->stash_read && t->stash_r_src == tgt && t->stash_r_txn == txn;
  if (!t->active || (t->bound && !stash_r && (t->req.src != tgt || t->req.txn != txn))) {
    pend_req *p = find_pend(tgt, txn);
    if (!p) return fail("TXRSP opcode 0x%02x to node 0x%02x TxnID 0x%03x with no request waiting", opcode, tgt, txn);
    t = start_txn(dbid, p->line, &st);
    if (!t) return st;
    if (bind_txn(t, tgt, txn)) return 1;
  } else if (!t->bound) {
    if (bind_txn(t, tgt, txn)) return 1;
  }
  int i = find_exp(t, X_RSP, r, -1);
  if (i < 0)
    return fail("TXRSP opcode 0x%02x to requester %d on ID %d not expected (request %s, line 0x%llx)", opcode, r,
                dbid, op_name(t->req.opcode), (unsigned long long)t->line);
  *e_opcode = t->exp[i].opcode;
  if (t->exp[i].resp >= 0) *e_resp = t->exp[i].resp;
  *e_resp_err = t->exp[i].resp_err;
  del_exp(t, i);
  g_checks++;
  return try_complete(t);
}

int cm_txdat(int tgt, int txn, int opcode, int resp_err, int resp, int dbid, int data_id, int home_nid,
             const svBitVecVal *be, const svBitVecVal *data,
             int *e_opcode, int *e_resp_err, int *e_resp, int *e_dbid, int *e_home_nid,
             svBitVecVal *e_be, svBitVecVal *e_data) {
  int st;
  int r = rn_of(tgt);
  uint8_t d[32], ed[32];
  bits_to_bytes(data, d);
  memcpy(ed, d, 32);
  *e_opcode = opcode; *e_resp_err = resp_err; *e_resp = resp; *e_dbid = dbid; *e_home_nid = g_home;
  e_be[0] = be[0];
  bytes_to_bits(ed, e_data);
  if (data_id > 1) return fail("TXDAT DataID %d", data_id);

  if (tgt == g_sn) {
    /* memory write data: TxnID is the subordinate's DBID */
    txn_rec *t = 0;
    for (int i = 0; i < NUM_ID; i++)
      if (g_txn[i].active && g_txn[i].wr_issued && g_txn[i].sub_dbid == txn && !g_txn[i].owe_sub_dbid &&
          find_exp(&g_txn[i], X_NCB, -1, data_id) >= 0) { t = &g_txn[i]; break; }
    if (!t) return fail("write data beat %d to the subordinate on its DBID 0x%03x, which no memory write expects", data_id, txn);
    int i = find_exp(t, X_NCB, -1, data_id);
    del_exp(t, i);
    *e_opcode = DAT_NON_COPY_BACK_WR_DATA;
    uint32_t ebe = (uint32_t)(t->wr_mask >> (32 * data_id));
    e_be[0] = ebe;
    for (int b = 0; b < 32; b++) {
      ed[b] = ((ebe >> b) & 1) ? t->wr_data[data_id * 32 + b] : d[b];
      if ((ebe >> b) & 1) t->L->mem[data_id * 32 + b] = t->wr_data[data_id * 32 + b];
    }
    bytes_to_bits(ed, e_data);
    g_checks++;
    return 0;
  }

  if (r < 0 && dbid != SINK_DBID)
    return fail("TXDAT opcode 0x%x to node 0x%02x, which is neither a requester nor the subordinate", opcode, tgt);
  if (dbid == SINK_DBID) {
    pend_req *p = find_pend(tgt, txn);
    if (!p) return fail("error CompData to node 0x%02x TxnID 0x%03x with no request waiting", tgt, txn);
    if (!p->error) return fail("error CompData to node 0x%02x TxnID 0x%03x (%s), a legal request", tgt, txn, op_name(p->opcode));
    int atomic = atomic_with_data(p->opcode);
    if (!is_read(p->opcode) && !(atomic && p->err_stage == 1))
      return fail("CompData error response to node 0x%02x TxnID 0x%03x for opcode 0x%02x", tgt, txn, p->opcode);
    if (p->err_beats & (1 << data_id)) return fail("error CompData beat %d repeated to node 0x%02x TxnID 0x%03x", data_id, tgt, txn);
    p->err_beats |= 1 << data_id;
    *e_opcode = DAT_COMP_DATA;
    *e_resp_err = atomic ? g_err_resperr_other : g_err_resperr_read;
    *e_resp = RESP_I;
    *e_dbid = SINK_DBID;
    if (!atomic) e_be[0] = 0xffffffffu;
    memset(ed, 0, 32);
    bytes_to_bits(ed, e_data);
    g_checks++;
    if (p->err_beats == 3) p->used = 0;
    return 0;
  }
  if (dbid >= NUM_REQ_ID) return fail("CompData to requester %d carries DBID %d outside the request IDs", r, dbid);
  txn_rec *t = &g_txn[dbid];
  if (!t->active) {
    pend_req *p = find_pend(tgt, txn);
    if (!p) return fail("CompData to node 0x%02x TxnID 0x%03x with no request waiting", tgt, txn);
    t = start_txn(dbid, p->line, &st);
    if (!t) return st;
    if (bind_txn(t, tgt, txn)) return 1;
  } else if (!t->bound) {
    if (bind_txn(t, tgt, txn)) return 1;
  }
  int i = find_exp(t, X_CDATA, r, data_id);
  if (i < 0)
    return fail("CompData beat %d to requester %d on ID %d not expected (request %s, line 0x%llx)", data_id, r,
                dbid, op_name(t->req.opcode), (unsigned long long)t->line);
  if ((t->stash_read || t->flow == FLOW_STASH_WRITE) && txn != dbid)
    return fail("stash CompData beat %d to requester %d on ID %d carries TxnID 0x%03x, expected the home ID", data_id,
                r, dbid, txn);
  *e_opcode = DAT_COMP_DATA;
  *e_resp = t->exp[i].resp;
  *e_resp_err = t->exp[i].resp_err;
  if (t->flow == FLOW_ATOMIC) {
    /* old target bytes at their lanes, zero elsewhere, and zero after an error */
    e_be[0] = (uint32_t)(t->atom_target >> (32 * data_id));
    memcpy(ed, t->atom_old + 32 * data_id, 32);
    bytes_to_bits(ed, e_data);
    del_exp(t, i);
    g_checks++;
    return try_complete(t);
  }
  e_be[0] = 0xffffffffu;
  /* a DERR beat carries data that must not be used, so its bytes are not compared */
  if (t->exp[i].resp_err != RESPERR_DERR) memcpy(ed, (t->r_from_mem ? t->r_mem : t->L->gold) + 32 * data_id, 32);
  bytes_to_bits(ed, e_data);
  del_exp(t, i);
  g_checks++;
  return try_complete(t);
}

/* Memory data of a home read reached the buffer. An error on either beat spoils the memory part
   of the line, so R gets DERR on both beats and the write-back keeps only snooped bytes. After a
   snoop error those bytes are bad as well, and a read then writes nothing back. */
static int sub_data(txn_rec *t, int data_id, int resp_err) {
  if (!t->owe_hread || (t->hread_beats & (1 << data_id))) return unexpected_dat(g_sn, t->id, DAT_COMP_DATA);
  t->hread_beats |= 1 << data_id;
  if (resp_err != RESPERR_OK) {
    /* whether a second bad beat of one read counts as a second error is left open */
    if (!t->hread_err) log_error(ERR_MEM_READ, -1, -1, t->line << 6, -1);
    if (!t->hread_err) g_errs[ERRS_READ][t->req.opcode & 127]++;
    else if (g_log_valid && g_log_overflow == 0) g_log_overflow = -1;
    t->hread_err = 1;
  }
  if (t->hread_beats == 3 && t->flow == FLOW_ATOMIC) {
    t->owe_hread = 0;
    t->atom_line_ready = 1;
    atomic_step(t);
    return 0;
  }
  if (t->hread_beats == 3) {
    int rr = t->req.rn;
    int err = (t->hread_err || t->snp_err) ? RESPERR_DERR : RESPERR_OK;
    t->owe_hread = 0;
    t->r_beat_err[0] = t->r_beat_err[1] = err;
    if (t->snp_err && t->snp_dirty && t->req.opcode != REQ_READ_UNIQUE && t->r_resp != RESP_I)
      t->L->lost_keeper = rr + 1;
    add_exp(t, X_CDATA, rr, DAT_COMP_DATA, t->r_resp, err, 0, 0);
    add_exp(t, X_CDATA, rr, DAT_COMP_DATA, t->r_resp, err, 1, 0);
    if (t->after_hread == 2) {
      if (t->snp_err) {
        t->wr_mask = 0;
      } else if (t->hread_err) {
        memcpy(t->wr_data, t->snp_data, 64);
        t->wr_mask = t->snp_mask;
      } else {
        memcpy(t->wr_data, t->L->gold, 64);
        t->wr_mask = FULL_MASK;
      }
      if (t->wr_mask) add_exp(t, X_MEMWR, -1, 0, 0, 0, 0, 0);
    }
  }
  return 0;
}

/* The subordinate marked a DMT beat to the requester; the home never sees it */
int cm_sub_dmt_error(int id, int data_id) {
  if (id < 0 || id >= NUM_REQ_ID || !g_txn[id].active || !g_txn[id].bound)
    return fail("DMT data beat %d with an error on ID %d, which has no transaction in progress", data_id, id);
  g_txn[id].r_beat_err[data_id & 1] = RESPERR_DERR;
  return 0;
}

/* ------------------------------------------------------------------ */
/* Home inputs */

/* A response on an ID with nothing in flight is dropped and logged by the unit of its opcode,
   whatever node sent it. Only Comp and DBIDResp in MESH reach the memory port here.
   Responses on a live ID that it does not owe are not predicted and stay unlogged here. */
static int unexpected_rsp(int src, int txn, int opcode) {
  int unit = UNIT_MEMPORT;
  if (opcode == RSP_COMP_ACK) unit = UNIT_TRACKER;
  else if (opcode == RSP_SNP_RESP || opcode == RSP_SNP_RESP_FWDED) unit = UNIT_SNOOP;
  log_error(ERR_UNEXPECTED_RSP, unit, src, 0, txn);
  return 0;
}

/* Opcodes that some unit of the home takes: snoop responses and CompAck, and in MESH the
   subordinate's Comp and DBIDResp */
static int rsp_taken(int opcode) {
  if (opcode == RSP_SNP_RESP || opcode == RSP_COMP_ACK || opcode == RSP_SNP_RESP_FWDED) return 1;
  return !g_axi && (opcode == RSP_COMP || opcode == RSP_DBID_RESP);
}

int cm_rxrsp(int src, int txn, int opcode, int resp_err, int resp, int fwd_state, int dbid) {
  int r = rn_of(src);
  int pull = g_next_pull;
  g_next_pull = 0;
  if (txn == SINK_DBID) return 0;

  /* Any other opcode is dropped and logged by the tracker, whatever its source and ID */
  if (!rsp_taken(opcode)) {
    log_error(ERR_UNEXPECTED_RSP, UNIT_TRACKER, src, 0, txn);
    return 0;
  }
  if (src == g_sn) {
    if (txn >= NUM_ID || !g_txn[txn].active) return unexpected_rsp(src, txn, opcode);
    txn_rec *t = &g_txn[txn];
    if (opcode == RSP_DBID_RESP && t->owe_sub_dbid) {
      t->owe_sub_dbid = 0;
      t->owe_sub_comp = 1;
      t->sub_dbid = dbid;
      add_exp(t, X_NCB, -1, DAT_NON_COPY_BACK_WR_DATA, 0, 0, 0, 0);
      add_exp(t, X_NCB, -1, DAT_NON_COPY_BACK_WR_DATA, 0, 0, 1, 0);
      return 0;
    }
    if (opcode == RSP_COMP && t->owe_sub_comp && find_exp(t, X_NCB, -1, -1) < 0)
      return mem_write_done(t, resp_err != RESPERR_OK);
    return 0;
  }

  /* The memory port takes Comp and DBIDResp from any node */
  if (opcode == RSP_COMP || opcode == RSP_DBID_RESP) {
    if (txn >= NUM_ID || !g_txn[txn].active) return unexpected_rsp(src, txn, opcode);
    return 0;
  }
  if (r < 0) return 0;
  if (txn >= NUM_ID || !g_txn[txn].active) return unexpected_rsp(src, txn, opcode);
  txn_rec *t = &g_txn[txn];
  if (opcode == RSP_SNP_RESP && pull) t->pull_mask |= 1u << r;
  if (opcode == RSP_COMP_ACK && t->bound && t->flow == FLOW_STASH_WRITE && t->stash_t == r && t->owe_compack) {
    t->owe_compack = 0;
    add_exp(t, X_RSP, t->req.rn, RSP_COMP, RESP_I, t->comp_err, 0, 0);
    return try_complete(t);
  }
  if (opcode == RSP_COMP_ACK) {
    if (t->bound && t->req.rn == r && t->owe_compack) {
      t->owe_compack = 0;
      return try_complete(t);
    }
    return 0;
  }
  if (opcode == RSP_SNP_RESP || opcode == RSP_SNP_RESP_FWDED)
    return handle_rsp(t, r, opcode, resp, fwd_state, resp_err);
  return 0;
}

int cm_rxdat(int src, int txn, int opcode, int resp_err, int resp, int fwd_state, int dbid, int data_id,
             const svBitVecVal *be, const svBitVecVal *data) {
  int r = rn_of(src);
  uint8_t d[32];
  bits_to_bytes(data, d);
  if (txn == SINK_DBID) return 0;
  if (txn >= NUM_ID || data_id > 1) return unexpected_dat(src, txn, opcode);
  txn_rec *t = &g_txn[txn];
  if (!t->active) return unexpected_dat(src, txn, opcode);

  /* Memory data comes from the subordinate only, and never on the fabric in AXI */
  if (opcode == DAT_COMP_DATA && (src != g_sn || g_axi)) return unexpected_dat(src, txn, opcode);
  if (src == g_sn) {
    if (opcode != DAT_COMP_DATA) return unexpected_dat(src, txn, opcode);
    if (!t->bound) {
      if (t->nrec >= MAX_REC) return fail("model record overflow on ID %d", t->id);
      rec_ev *e = &t->rec[t->nrec++];
      memset(e, 0, sizeof(*e));
      e->kind = EV_SUBDAT; e->data_id = data_id; e->resp_err = resp_err;
      return 0;
    }
    if (sub_data(t, data_id, resp_err)) return 1;
    return try_complete(t);
  }
  if (r < 0) return unexpected_dat(src, txn, opcode);
  if (opcode == DAT_COPY_BACK_WR_DATA) {
    if (!t->bound || t->req.rn != r || !t->owe_cbwd || (t->cbwd_beats & (1 << data_id)))
      return unexpected_dat(src, txn, opcode);
    uint32_t b32 = be[0];
    t->cbwd_beats |= 1 << data_id;
    t->cbwd_resp = resp;
    for (int b = 0; b < 32; b++)
      if ((b32 >> b) & 1) {
        t->cbwd_data[data_id * 32 + b] = d[b];
        t->cbwd_mask |= 1ULL << (data_id * 32 + b);
      }
    const uint8_t *gold = sent_value(t, r);
    if (resp_dirty(resp))
      for (int b = 0; b < 32; b++)
        if (((b32 >> b) & 1) && d[b] != gold[data_id * 32 + b])
          return fail("requester %d copyback byte %d of line 0x%llx is 0x%02x, coherent value 0x%02x", r,
                      data_id * 32 + b, (unsigned long long)t->line, d[b], gold[data_id * 32 + b]);
    if (t->cbwd_beats == 3) {
      t->owe_cbwd = 0;
      if (resp_dirty(t->cbwd_resp) && t->cbwd_mask) {
        memcpy(t->wr_data, t->cbwd_data, 64);
        t->wr_mask = t->cbwd_mask;
        add_exp(t, X_MEMWR, -1, 0, 0, 0, 0, 0);
      }
    }
    return try_complete(t);
  }
  if (opcode == DAT_NON_COPY_BACK_WR_DATA) {
    if (!t->bound || t->req.rn != r || !t->owe_wdata || (t->wdata_beats & (1 << data_id)))
      return unexpected_dat(src, txn, opcode);
    uint32_t b32 = be[0];
    t->wdata_beats |= 1 << data_id;
    if (resp_err != RESPERR_OK && !t->wdata_err) g_errs[ERRS_WRITE][t->req.opcode & 127]++;
    if (resp_err != RESPERR_OK) t->wdata_err = 1;
    for (int b = 0; b < 32; b++)
      if ((b32 >> b) & 1) {
        t->req_data[data_id * 32 + b] = d[b];
        t->req_mask |= 1ULL << (data_id * 32 + b);
      }
    if (t->wdata_beats == 3) {
      t->owe_wdata = 0;
      if (!t->wdata_err && (t->flow == FLOW_WRITE_UNIQUE_FULL || t->flow == FLOW_WRITE_UNIQUE_PTL))
        snoop_set(t, t->wr_snoops, t->flow == FLOW_WRITE_UNIQUE_FULL ? SNP_MAKE_INVALID : SNP_UNIQUE);
      if (!t->wdata_err && t->flow == FLOW_STASH_WRITE) stash_write_snoops(t);
      decide_flow(t);
    }
    return try_complete(t);
  }
  if (opcode == DAT_SNP_RESP_DATA || opcode == DAT_SNP_RESP_DATA_PTL || opcode == DAT_SNP_RESP_DATA_FWDED)
    return handle_dat(t, r, opcode, resp, fwd_state, resp_err, data_id, be[0], d);
  return unexpected_dat(src, txn, opcode);
}

/* The testbench flipped two bits of a filter way. The entry of the line it held, if any, is
   gone at once, and the next lookup in the set finds the error. */
int cm_sf_poison(int set, int way, long long line) {
  if (set < 0 || set >= SF_SETS || way < 0 || way > 15) return fail("filter error injected into set %d way %d", set, way);
  if (g_set_err_way[set]) return fail("second filter error injected into set %d before a lookup found the first", set);
  g_set_err_way[set] = (uint8_t)(way + 1);
  if (line >= 0) {
    line_rec *L = get_line((uint64_t)line);
    if (line_set(L->line) != set) return fail("line 0x%llx is not in filter set %d", line, set);
    L->sf_state = SF_I; L->sf_owner = 0; L->sf_pres = 0; L->lookup_pres = 0;
    L->unrecorded = 1;
  }
  g_checks++;
  return 0;
}

/* Software cleared the poisoned way of a set after flushing every cache */
int cm_sf_poison_clear(int set) {
  if (set < 0 || set >= SF_SETS || !g_set_poisoned[set]) return fail("poison clear of set %d, which has no poisoned way", set);
  for (int h = 0; h < (1 << 16); h++)
    for (line_rec *L = g_hash[h]; L; L = L->next) {
      if (line_set(L->line) != set) continue;
      /* A copy taken under a broadcast whose request is still in flight is recorded by that
         request's update, which checks it */
      int recording = L->active >= 0 && g_txn[L->active].bcast && !g_txn[L->active].binv;
      for (int r = 0; r < NUM_RN; r++)
        if (L->unrecorded && !recording && L->rn_state[r] != ST_I)
          return fail("poison clear of set %d while requester %d still holds unrecorded line 0x%llx", set, r,
                      (unsigned long long)L->line);
      L->unrecorded = 0;
    }
  g_set_poisoned[set] = 0;
  g_poison_used--;
  for (int id = 0; id < NUM_ID; id++)
    if (g_txn[id].active && line_set(g_txn[id].line) == set) {
      cover(COV_MEET, MEET_POISON_CLEAR_LOOKUP, 0, 0);
      break;
    }
  return 0;
}

/* Software reinitialized the filter after stopping traffic and flushing every cache */
int cm_sf_reinit(void) {
  for (int id = 0; id < NUM_ID; id++)
    if (g_txn[id].active) return fail("filter reinitialized while home ID %d is active", id);
  for (int h = 0; h < (1 << 16); h++)
    for (line_rec *L = g_hash[h]; L; L = L->next) {
      for (int r = 0; r < NUM_RN; r++)
        if (L->rn_state[r] != ST_I)
          return fail("filter reinitialized while requester %d still holds line 0x%llx", r,
                      (unsigned long long)L->line);
      L->sf_state = SF_I; L->sf_owner = 0; L->sf_pres = 0; L->lookup_pres = 0;
      L->unrecorded = 0;
    }
  memset(g_set_poisoned, 0, sizeof(g_set_poisoned));
  memset(g_set_err_way, 0, sizeof(g_set_err_way));
  g_poison_used = 0;
  g_sf_overflow = 0;
  g_checks++;
  return 0;
}

/* Whether the model predicts the outcome of an error in requester r's answer to the snoop on
   ID id. The requester gives its state before the snoop and its answer (0 SnpResp,
   1 SnpRespFwded, 2 SnpRespData, 3 SnpRespDataPtl, 4 SnpRespDataFwded). Every snoop of a
   transaction in progress is predicted. One not yet tied to its request is a ReadUnique's or a
   broadcast read's, and is judged when the request is known. */
int cm_snoop_error_ok(int id, int r, int state, int kind) {
  (void)state;
  (void)kind;
  if (id < 0 || id >= NUM_ID || r < 0 || r >= NUM_RN) return 0;
  return g_txn[id].active;
}

/* Errors of one kind (0 snoop answers, 1 write data, 2 home reads) met by requests of one
   opcode, or by back-invalidations for opcode 128 */
long long cm_error_count(int kind, int op) {
  if (kind < 0 || kind > 2 || op < 0 || op > 128) return 0;
  return g_errs[kind][op];
}

/* Exclusive stores that passed (0) or failed (1) their monitor check */
long long cm_excl_count(int failed) { return g_excl_count[failed != 0]; }

long long cm_followups(void) { return g_followups; }

long long cm_bcast_hits(void) { return g_bcast_hits; }

long long cm_lost_rereads(void) { return g_lost_rereads; }

/* Data beats dropped as unexpected so far */
long long cm_unexpected_dat(void) { return g_unexpected_dat; }

/* ------------------------------------------------------------------ */
/* AXI memory port. The AXI ID is the home ID modulo 64 or 32, so events are matched to their
   transaction by line, which has one transaction at a time. */

void cm_axi_build(int on) { g_axi = on; }

static txn_rec *axi_txn(uint64_t line) {
  line_rec *L = get_line(line);
  return L->active >= 0 ? &g_txn[L->active] : 0;
}

int cm_axi_ar(int arid, long long addr, int *e_qos) {
  uint64_t line = (uint64_t)addr >> 6;
  txn_rec *t = axi_txn(line);
  *e_qos = -1;
  if (!t) {
    line_rec *L = get_line(line);
    if (L->axi_arid >= 0) return fail("AXI read of line 0x%llx on ARID %d while its read on ARID %d is still unmatched",
                                      (unsigned long long)line, arid, L->axi_arid);
    L->axi_arid = arid;
    L->axi_beats = L->axi_err = 0;
    return 0;
  }
  if (t->binv) return fail("AXI read of line 0x%llx during its back-invalidation on ID %d", (unsigned long long)line, t->id);
  if (t->id % 64 != arid)
    return fail("AXI read of line 0x%llx on ARID %d, but its transaction is on home ID %d", (unsigned long long)line,
                arid, t->id);
  if (!t->bound) {
    if (t->nrec >= MAX_REC) return fail("model record overflow on ID %d", t->id);
    rec_ev *e = &t->rec[t->nrec++];
    memset(e, 0, sizeof(*e));
    e->kind = EV_HREAD;
    return 0;
  }
  *e_qos = t->req.qos;
  if (home_read(t)) return 1;
  return try_complete(t);
}

int cm_axi_r(long long line, int beat, int error) {
  txn_rec *t = axi_txn((uint64_t)line);
  int resp_err = error ? RESPERR_DERR : RESPERR_OK;
  if (!t) {
    line_rec *L = get_line((uint64_t)line);
    if (L->axi_arid < 0 || ((L->axi_beats >> beat) & 1))
      return fail("AXI read beat %d of line 0x%llx with no read outstanding", beat, line);
    L->axi_beats |= 1 << beat;
    if (error) L->axi_err |= 1 << beat;
    return 0;
  }
  if (!t->bound) {
    if (t->nrec >= MAX_REC) return fail("model record overflow on ID %d", t->id);
    rec_ev *e = &t->rec[t->nrec++];
    memset(e, 0, sizeof(*e));
    e->kind = EV_SUBDAT; e->data_id = beat; e->resp_err = resp_err;
    return 0;
  }
  if (sub_data(t, beat, resp_err)) return 1;
  return try_complete(t);
}

int cm_axi_aw(int awid, long long addr, int *e_qos) {
  uint64_t line = (uint64_t)addr >> 6;
  txn_rec *t = axi_txn(line);
  *e_qos = -1;
  if (!t) return fail("AXI write of line 0x%llx with no transaction in progress", (unsigned long long)line);
  if (t->id % 32 != awid)
    return fail("AXI write of line 0x%llx on AWID %d, but its transaction is on home ID %d", (unsigned long long)line,
                awid, t->id);
  if (bind_for_write(t)) return 1;
  int i = find_exp(t, X_MEMWR, -1, -1);
  if (i < 0 || t->owe_sub_comp) return fail("AXI write on ID %d (line 0x%llx) not expected", t->id, (unsigned long long)line);
  del_exp(t, i);
  t->owe_sub_comp = 1;
  t->wr_issued = 1;
  add_exp(t, X_NCB, -1, 0, 0, 0, 0, 0);
  add_exp(t, X_NCB, -1, 0, 0, 0, 1, 0);
  *e_qos = t->binv ? 0xc : t->bound ? t->req.qos : -1;
  g_checks++;
  return 0;
}

/* A W beat: the expected strobes are the write's byte mask, and the strobed bytes its data */
int cm_axi_w(long long line, int beat, const svBitVecVal *data, svBitVecVal *e_strb, svBitVecVal *e_data) {
  txn_rec *t = axi_txn((uint64_t)line);
  uint8_t d[32], ed[32];
  if (!t || !t->owe_sub_comp) return fail("AXI write beat %d of line 0x%llx with no write outstanding", beat, line);
  int i = find_exp(t, X_NCB, -1, beat);
  if (i < 0) return fail("AXI write beat %d of line 0x%llx on ID %d repeated or out of order", beat, line, t->id);
  del_exp(t, i);
  bits_to_bytes(data, d);
  uint32_t strb = (uint32_t)(t->wr_mask >> (32 * beat));
  e_strb[0] = strb;
  for (int b = 0; b < 32; b++) {
    ed[b] = ((strb >> b) & 1) ? t->wr_data[beat * 32 + b] : d[b];
    if ((strb >> b) & 1) t->L->mem[beat * 32 + b] = t->wr_data[beat * 32 + b];
  }
  bytes_to_bits(ed, e_data);
  g_checks++;
  return 0;
}

int cm_axi_b(long long line, int error) {
  txn_rec *t = axi_txn((uint64_t)line);
  if (!t || !t->owe_sub_comp || find_exp(t, X_NCB, -1, -1) >= 0)
    return fail("AXI write response for line 0x%llx with no complete write outstanding", line);
  return mem_write_done(t, error);
}

/* ------------------------------------------------------------------ */
/* Requester side: states, stores, read results */

static int rn_valid(int s) { return s != ST_I; }
static int rn_unique(int s) { return s == ST_UC || s == ST_UD || s == ST_UDP || s == ST_UCE; }

int cm_rn_state(int r, long long line, int state, long long mask) {
  line_rec *L = get_line((uint64_t)line);
  L->rn_state[r] = (uint8_t)state;
  L->rn_mask[r] = (uint64_t)mask;
  if (!rn_valid(state)) return 0;

  /* single writer */
  for (int i = 0; i < NUM_RN; i++) {
    if (i == r || !rn_valid(L->rn_state[i])) continue;
    if (rn_unique(state) || rn_unique(L->rn_state[i]))
      return fail("single writer broken on line 0x%llx: requester %d entered %s while requester %d holds %s",
                  (unsigned long long)line, r, st_name[state], i, st_name[L->rn_state[i]]);
  }
  /* inclusion */
  int held = (L->sf_pres >> r) & 1;
  for (int i = 0; i < NUM_ID && !held; i++)
    if (g_txn[i].active && g_txn[i].binv && g_txn[i].line == (uint64_t)line && ((g_txn[i].snp_allowed >> r) & 1))
      held = 1;
  /* A request that broadcast records every copy of its line with its update, before it
     completes, and its completion checks that */
  for (int i = 0; i < NUM_ID && !held; i++)
    if (g_txn[i].active && !g_txn[i].binv && g_txn[i].bcast && g_txn[i].line == (uint64_t)line) held = 1;
  if (!held && !L->unrecorded)
    return fail("filter inclusion broken on line 0x%llx: requester %d entered %s but is not in the presence set 0x%08x (state %s)",
                (unsigned long long)line, r, st_name[state], L->sf_pres, sf_name[L->sf_state]);
  g_checks += 2;
  return 0;
}

int cm_rn_store(int r, long long line, const svBitVecVal *d0, const svBitVecVal *d1, long long mask) {
  line_rec *L = get_line((uint64_t)line);
  uint8_t b[64];
  int s = L->rn_state[r];
  if (!(s == ST_UC || s == ST_UD || s == ST_UDP || s == ST_UCE))
    return fail("requester %d stored to line 0x%llx in state %s", r, (unsigned long long)line, st_name[s]);
  bits_to_bytes(d0, b);
  bits_to_bytes(d1, b + 32);
  for (int i = 0; i < 64; i++)
    if (((uint64_t)mask >> i) & 1) L->gold[i] = b[i];
  return 0;
}

/* A requester sends an atomic; the flit's SnoopMe goes with its TxnID */
int cm_rn_snoop_me(int r, int txn, int snoop_me) {
  g_snoop_me[r & 31][txn & 0xfff] = snoop_me != 0;
  return 0;
}

/* A forwarder sent its line to the requester. An owner that keeps the line unique after
   SnpOnceFwd may store again before the data arrives, so the expected data is taken now. */
int cm_rn_forwarded(int r, long long line) {
  line_rec *L = get_line((uint64_t)line);
  if (L->active < 0) return fail("requester %d forwarded line 0x%llx with no transaction in progress", r, (unsigned long long)line);
  txn_rec *t = &g_txn[L->active];
  if (!t->bound || t->q != r)
    return fail("requester %d forwarded line 0x%llx, but ID %d expects no forward from it", r, (unsigned long long)line, t->id);
  t->r_from_mem = 1;
  memcpy(t->r_mem, L->gold, 64);
  return 0;
}

/* A requester sent snoop or copyback data. A copy left writable may be stored to again before
   the data reaches the home, so the value it must carry is taken now. */
int cm_rn_sent(int r, long long line) {
  line_rec *L = get_line((uint64_t)line);
  if (L->active < 0)
    return fail("requester %d sent data for line 0x%llx with no transaction in progress", r, (unsigned long long)line);
  txn_rec *t = &g_txn[L->active];
  memcpy(t->sent_gold[r & 31], L->gold, 64);
  t->sent_valid |= 1u << (r & 31);
  return 0;
}

/* Expected result of a requester's read, asked when its last data beat arrives. A pulled
   StashOnce names its target with the home ID as TxnID, which the target's own read may use
   too, so it is left to cm_rn_stash_read. */
int cm_rn_read(int r, int txn, int *e_resp, int *e_err0, int *e_err1, svBitVecVal *e_d0, svBitVecVal *e_d1) {
  int src = g_base + r;
  for (int i = 0; i < NUM_REQ_ID; i++) {
    txn_rec *t = &g_txn[i];
    if (!t->active || !t->bound || t->stash_read || t->req.src != src || t->req.txn != txn) continue;
    if (!is_read(t->req.opcode)) return fail("requester %d got read data on TxnID 0x%03x for %s", r, txn, op_name(t->req.opcode));
    if (t->r_resp < 0) return fail("model has no read result for requester %d TxnID 0x%03x", r, txn);
    *e_resp = t->r_resp;
    *e_err0 = t->r_beat_err[0];
    *e_err1 = t->r_beat_err[1];
    const uint8_t *src_data = t->r_from_mem ? t->r_mem : t->L->gold;
    bytes_to_bits(src_data, e_d0);
    bytes_to_bits(src_data + 32, e_d1);
    g_checks++;
    return 0;
  }
  pend_req *p = find_pend(src, txn);
  if (p && p->error) return fail("requester %d got CompData for malformed TxnID 0x%03x without the error response", r, txn);
  return fail("requester %d got read data on TxnID 0x%03x, which the home never serialized", r, txn);
}

/* Quiescent checkpoint: every valid copy is in its line's presence set, one writer at most */
int cm_checkpoint(void) {
  for (int h = 0; h < (1 << 16); h++)
    for (line_rec *L = g_hash[h]; L; L = L->next) {
      int unique = -1, valid = 0;
      for (int r = 0; r < NUM_RN; r++) {
        int s = L->rn_state[r];
        if (s == ST_I) continue;
        valid++;
        if (rn_unique(s)) unique = r;
        if (!L->unrecorded && !((L->sf_pres >> r) & 1))
          return fail("checkpoint: requester %d holds line 0x%llx in %s outside the presence set 0x%08x",
                      r, (unsigned long long)L->line, st_name[s], L->sf_pres);
      }
      if (unique >= 0 && valid > 1)
        return fail("checkpoint: requester %d holds line 0x%llx unique beside %d other copies", unique,
                    (unsigned long long)L->line, valid - 1);
      if (L->sf_state == SF_I && L->sf_pres)
        return fail("checkpoint: line 0x%llx has presence 0x%08x in state I", (unsigned long long)L->line, L->sf_pres);
      g_checks++;
    }
  return 0;
}

/* Lines for the filter RAM checkpoint: every line the run has touched */
static line_rec **g_sf_list;
static int g_sf_count, g_sf_cap;

int cm_sf_lines(void) {
  g_sf_count = 0;
  for (int h = 0; h < (1 << 16); h++)
    for (line_rec *L = g_hash[h]; L; L = L->next) {
      if (g_sf_count == g_sf_cap) {
        g_sf_cap = g_sf_cap ? 2 * g_sf_cap : 1024;
        g_sf_list = (line_rec **)realloc(g_sf_list, g_sf_cap * sizeof(line_rec *));
        if (!g_sf_list) { fprintf(stderr, "model out of memory\n"); abort(); }
      }
      g_sf_list[g_sf_count++] = L;
    }
  return g_sf_count;
}

int cm_sf_line(int i, long long *line, int *holders, int *sf_state, int *sf_owner, int *sf_pres) {
  if (i < 0 || i >= g_sf_count) return fail("filter checkpoint asked for line %d of %d", i, g_sf_count);
  line_rec *L = g_sf_list[i];
  uint32_t mask = 0;
  for (int r = 0; r < NUM_RN; r++) if (L->rn_state[r] != ST_I && !L->unrecorded) mask |= 1u << r;
  *line = (long long)L->line;
  *holders = (int)mask;
  *sf_state = L->sf_state;
  *sf_owner = L->sf_owner;
  *sf_pres = (int)L->sf_pres;
  g_checks++;
  return 0;
}

/* A transaction of the line has sent its first message, so its lookup is done */
int cm_line_active(long long line) {
  return get_line((uint64_t)line)->active >= 0;
}

/* QoS and partition of the transaction on a home ID, -1 while unknown */
int cm_txn_qos(int id) {
  if (id < 0 || id >= NUM_ID || !g_txn[id].active) return -1;
  if (g_txn[id].binv) return 0xc;
  return g_txn[id].bound ? g_txn[id].req.qos : -1;
}

int cm_txn_part(int id) {
  if (id < 0 || id >= NUM_REQ_ID || !g_txn[id].active || !g_txn[id].bound) return -1;
  return g_txn[id].req.part;
}

/* Everything serialized has finished and nothing waits at the home */
int cm_quiet(void) {
  for (int i = 0; i < NUM_ID; i++)
    if (g_txn[i].active) {
      char buf[512];
      describe_owed(&g_txn[i], buf, sizeof(buf));
      return fail("ID %d on line 0x%llx (%s from node 0x%02x) never finished, it still owes %s", i,
                  (unsigned long long)g_txn[i].line, g_txn[i].bound ? op_name(g_txn[i].req.opcode) : "unbound",
                  g_txn[i].req.src, buf);
    }
  for (int i = 0; i < 4096; i++)
    if (g_pend[i].used)
      return fail("request from node 0x%02x TxnID 0x%03x (%s, line 0x%llx) never answered", g_pend[i].src,
                  g_pend[i].txn, op_name(g_pend[i].opcode), (unsigned long long)g_pend[i].line);
  return 0;
}

#ifdef __cplusplus
}
#endif

// Angler-HN shared parameters, encodings, flit layouts and unit-to-unit types
package ahn_pkg;

  // Some constants are published for the testbench and the documents only
  /* verilator lint_off UNUSEDPARAM */

  // Build selector
  typedef enum logic {
    MEM_PORT_MESH = 1'b0,
    MEM_PORT_AXI  = 1'b1
  } mem_port_e;

  // Sizes
  // The proofs of make formal shrink the first three from the command line,
  // and the layout of make pnr shrinks them all.
`ifndef AHN_NUM_RN
`define AHN_NUM_RN 32
`endif
`ifndef AHN_NUM_ID
`define AHN_NUM_ID 96
`endif
`ifndef AHN_NUM_REQ_ID
`define AHN_NUM_REQ_ID 88
`endif
`ifndef AHN_REQ_QUEUE_DEPTH
`define AHN_REQ_QUEUE_DEPTH 16
`endif
`ifndef AHN_SF_SETS
`define AHN_SF_SETS 4096
`endif
`ifndef AHN_SF_WAYS
`define AHN_SF_WAYS 16
`endif
  localparam int unsigned NUM_RN = `AHN_NUM_RN;
  localparam int unsigned NUM_ID = `AHN_NUM_ID;
  localparam int unsigned NUM_REQ_ID = `AHN_NUM_REQ_ID;
  localparam int unsigned NUM_BINV = NUM_ID - NUM_REQ_ID;
  localparam int unsigned BINV_ID_BASE = NUM_REQ_ID;
  localparam int unsigned NUM_PART = 16;
  localparam int unsigned NUM_CLASS = 4;
  localparam int unsigned TOP_CLASS = 3;
  localparam int unsigned TOP_CLASS_HELD = 4;
  localparam int unsigned MIN_QUOTA_SUM_MAX = NUM_REQ_ID - TOP_CLASS_HELD;
  localparam int unsigned REQ_QUEUE_DEPTH = `AHN_REQ_QUEUE_DEPTH;
  localparam int unsigned RETRY_DEPTH = 8;

  // Registers between i_rst_n and the logic: one at the port and one per unit
  localparam int unsigned RESET_STAGES = 2;

  // Field widths
  localparam int unsigned PA_W = 52;
  localparam int unsigned LINE_OFFSET_W = 6;
  localparam int unsigned LINE_W = PA_W - LINE_OFFSET_W;
  localparam int unsigned SLICE_LSB = 6;
  localparam int unsigned SLICE_W = 4;
  localparam int unsigned NODE_W = 8;
  localparam int unsigned TXN_W = 12;
  localparam int unsigned QOS_W = 4;
  localparam int unsigned CLASS_W = 2;
  localparam int unsigned PART_W = 4;
  localparam int unsigned SIZE_W = 3;
  localparam int unsigned RN_W = $clog2(NUM_RN);
  localparam int unsigned ID_W = $clog2(NUM_ID);
  localparam int unsigned MEM_SLOTS_W = $clog2(NUM_ID + 1);
  localparam int unsigned BINV_W = $clog2(NUM_BINV);
  localparam int unsigned DATA_W = 256;
  localparam int unsigned BE_W = DATA_W / 8;
  localparam int unsigned BEATS = 2;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned DATAID_W = 2;
  localparam int unsigned RESP_W = 3;
  localparam int unsigned RESPERR_W = 2;
  localparam int unsigned REQ_OPCODE_W = 7;
  localparam int unsigned RSP_OPCODE_W = 5;
  localparam int unsigned SNP_OPCODE_W = 5;
  localparam int unsigned DAT_OPCODE_W = 4;

  // Link layer
  localparam int unsigned RXREQ_CREDITS = REQ_QUEUE_DEPTH;
  localparam int unsigned RXRSP_CREDITS = 16;
  localparam int unsigned RXDAT_CREDITS = 16;
  localparam int unsigned TX_CREDIT_MAX = 31;
  localparam int unsigned TX_CREDIT_W = 5;

  // AXI4 and APB4
  localparam int unsigned AXI_RID_W = 6;
  localparam int unsigned AXI_WID_W = 5;
  localparam int unsigned APB_ADDR_W = 12;

  // Hamming check bits for a data width, and one overall parity bit
  function automatic int unsigned secded_check_bits(input int unsigned data_w);
    int unsigned hamming_w;
    hamming_w = 2;
    while ((2 ** hamming_w) < (data_w + hamming_w + 1)) begin
      hamming_w++;
    end
    return hamming_w + 1;
  endfunction

  // Snoop filter geometry
  // A way is stored in as many columns of the platform macro of its depth as
  // the coded entry and one spare bit need.
  localparam int unsigned SF_SETS = `AHN_SF_SETS;
  localparam int unsigned SF_WAYS = `AHN_SF_WAYS;
  localparam int unsigned SF_BANKS = 2;
  localparam int unsigned SF_ROWS = SF_SETS / SF_BANKS;
  localparam int unsigned SF_SET_W = $clog2(SF_SETS);
  localparam int unsigned SF_ROW_W = SF_SET_W - 1;
  localparam int unsigned SF_WAY_W = $clog2(SF_WAYS);
  localparam int unsigned SF_BANK_BIT = 10;
  localparam int unsigned SF_SET_LSB = 10;
  localparam int unsigned SF_TAG_LSB = SF_SET_LSB + SF_SET_W;
  localparam int unsigned SF_TAG_W = PA_W - SF_TAG_LSB;
  localparam int unsigned SF_STATE_W = 2;
  localparam int unsigned SF_ENTRY_W = SF_TAG_W + SF_STATE_W + RN_W + NUM_RN;
  localparam int unsigned SF_ECC_W = secded_check_bits(SF_ENTRY_W);
  localparam int unsigned SF_CODE_W = SF_ENTRY_W + SF_ECC_W;
  localparam int unsigned SF_COLUMN_W = (SF_ROWS == 64) ? 28 : 39;
  localparam int unsigned SF_COLUMNS = (SF_CODE_W + SF_COLUMN_W) / SF_COLUMN_W;
  localparam int unsigned SF_MACRO_W = SF_COLUMNS * SF_COLUMN_W;
  localparam int unsigned SF_SPARE_W = SF_MACRO_W - SF_CODE_W;
  localparam int unsigned SF_WRITE_QUEUE_DEPTH = 4;
  localparam int unsigned SF_DRAIN_VISIBLE = 2;
  localparam int unsigned SF_POISON_ENTRIES = 4;
  localparam int unsigned SF_INIT_CYCLES = SF_ROWS;

  // Reserved sink DBID for error responses
  localparam logic [TXN_W-1:0] SINK_DBID = 12'hfff;

  // Basic types
  typedef logic [PA_W-1:0] pa_t;
  typedef logic [LINE_W-1:0] line_t;
  typedef logic [NODE_W-1:0] node_t;
  typedef logic [TXN_W-1:0] txn_t;
  typedef logic [RN_W-1:0] rn_t;
  typedef logic [NUM_RN-1:0] rn_mask_t;
  typedef logic [ID_W-1:0] id_t;
  typedef logic [NUM_ID-1:0] id_mask_t;
  typedef logic [BINV_W-1:0] binv_t;
  typedef logic [PART_W-1:0] part_t;
  typedef logic [CLASS_W-1:0] class_t;
  typedef logic [QOS_W-1:0] qos_t;
  typedef logic [SIZE_W-1:0] size_t;
  typedef logic [DATA_W-1:0] data_t;
  typedef logic [BE_W-1:0] be_t;
  typedef logic [BEATS*BE_W-1:0] line_mask_t;
  typedef logic [DATAID_W-1:0] dataid_t;
  typedef logic [SF_TAG_W-1:0] sf_tag_t;
  typedef logic [SF_SET_W-1:0] sf_set_t;
  typedef logic [SF_ROW_W-1:0] sf_row_t;
  typedef logic [SF_WAY_W-1:0] sf_way_t;
  typedef logic [SF_ECC_W-1:0] sf_ecc_t;

  // REQ opcodes (RXREQ from requesters, TXREQ to the subordinate)
  typedef enum logic [REQ_OPCODE_W-1:0] {
    REQ_PCRD_RETURN        = 7'h00,
    REQ_READ_SHARED        = 7'h01,
    REQ_READ_CLEAN         = 7'h02,
    REQ_READ_ONCE          = 7'h03,
    REQ_READ_NO_SNP        = 7'h04,
    REQ_READ_UNIQUE        = 7'h05,
    REQ_READ_NOT_SHARED_DIRTY = 7'h06,
    REQ_CLEAN_SHARED       = 7'h08,
    REQ_CLEAN_INVALID      = 7'h09,
    REQ_MAKE_INVALID       = 7'h0a,
    REQ_CLEAN_UNIQUE       = 7'h0b,
    REQ_MAKE_UNIQUE        = 7'h0c,
    REQ_EVICT              = 7'h0d,
    REQ_WRITE_CLEAN_FULL   = 7'h11,
    REQ_WRITE_UNIQUE_PTL   = 7'h12,
    REQ_WRITE_UNIQUE_FULL  = 7'h13,
    REQ_WRITE_BACK_PTL     = 7'h14,
    REQ_WRITE_BACK_FULL    = 7'h15,
    REQ_WRITE_NO_SNP_PTL   = 7'h16,
    REQ_WRITE_NO_SNP_FULL  = 7'h17,
    REQ_WRITE_UNIQUE_FULL_STASH = 7'h18,
    REQ_STASH_ONCE_UNIQUE  = 7'h19,
    REQ_STASH_ONCE_SHARED  = 7'h1a,
    REQ_ATOMIC_STORE_ADD   = 7'h20,
    REQ_ATOMIC_STORE_CLR   = 7'h21,
    REQ_ATOMIC_STORE_EOR   = 7'h22,
    REQ_ATOMIC_STORE_SET   = 7'h23,
    REQ_ATOMIC_STORE_SMAX  = 7'h24,
    REQ_ATOMIC_STORE_SMIN  = 7'h25,
    REQ_ATOMIC_STORE_UMAX  = 7'h26,
    REQ_ATOMIC_STORE_UMIN  = 7'h27,
    REQ_ATOMIC_LOAD_ADD    = 7'h28,
    REQ_ATOMIC_LOAD_CLR    = 7'h29,
    REQ_ATOMIC_LOAD_EOR    = 7'h2a,
    REQ_ATOMIC_LOAD_SET    = 7'h2b,
    REQ_ATOMIC_LOAD_SMAX   = 7'h2c,
    REQ_ATOMIC_LOAD_SMIN   = 7'h2d,
    REQ_ATOMIC_LOAD_UMAX   = 7'h2e,
    REQ_ATOMIC_LOAD_UMIN   = 7'h2f,
    REQ_ATOMIC_SWAP        = 7'h30,
    REQ_ATOMIC_COMPARE     = 7'h31
  } req_op_e;

  // Atomic operation, low three bits of AtomicStore and AtomicLoad opcodes
  typedef enum logic [2:0] {
    ATOMIC_ADD  = 3'd0,
    ATOMIC_CLR  = 3'd1,
    ATOMIC_EOR  = 3'd2,
    ATOMIC_SET  = 3'd3,
    ATOMIC_SMAX = 3'd4,
    ATOMIC_SMIN = 3'd5,
    ATOMIC_UMAX = 3'd6,
    ATOMIC_UMIN = 3'd7
  } atomic_op_e;

  // RSP opcodes
  typedef enum logic [RSP_OPCODE_W-1:0] {
    RSP_SNP_RESP        = 5'h01,
    RSP_COMP_ACK        = 5'h02,
    RSP_RETRY_ACK       = 5'h03,
    RSP_COMP            = 5'h04,
    RSP_COMP_DBID_RESP  = 5'h05,
    RSP_DBID_RESP       = 5'h06,
    RSP_PCRD_GRANT      = 5'h07,
    RSP_READ_RECEIPT    = 5'h08,
    RSP_SNP_RESP_FWDED  = 5'h09
  } rsp_op_e;

  // SNP opcodes
  typedef enum logic [SNP_OPCODE_W-1:0] {
    SNP_SHARED          = 5'h01,
    SNP_CLEAN           = 5'h02,
    SNP_ONCE            = 5'h03,
    SNP_NOT_SHARED_DIRTY = 5'h04,
    SNP_UNIQUE_STASH    = 5'h05,
    SNP_MAKE_INVALID_STASH = 5'h06,
    SNP_UNIQUE          = 5'h07,
    SNP_CLEAN_SHARED    = 5'h08,
    SNP_CLEAN_INVALID   = 5'h09,
    SNP_MAKE_INVALID    = 5'h0a,
    SNP_STASH_UNIQUE    = 5'h0b,
    SNP_STASH_SHARED    = 5'h0c,
    SNP_SHARED_FWD      = 5'h11,
    SNP_CLEAN_FWD       = 5'h12,
    SNP_ONCE_FWD        = 5'h13,
    SNP_NOT_SHARED_DIRTY_FWD = 5'h14,
    SNP_UNIQUE_FWD      = 5'h17
  } snp_op_e;

  // DAT opcodes
  typedef enum logic [DAT_OPCODE_W-1:0] {
    DAT_SNP_RESP_DATA       = 4'h1,
    DAT_COPY_BACK_WR_DATA   = 4'h2,
    DAT_NON_COPY_BACK_WR_DATA = 4'h3,
    DAT_COMP_DATA           = 4'h4,
    DAT_SNP_RESP_DATA_PTL   = 4'h5,
    DAT_SNP_RESP_DATA_FWDED = 4'h6,
    DAT_WRITE_DATA_CANCEL   = 4'h7
  } dat_op_e;

  // Resp field. Comp, CompData and forwarded state use I, SC, UC, UD_PD and SD_PD.
  // Snoop responses and copyback data use all eight, where _PD means dirty data is passed.
  typedef enum logic [RESP_W-1:0] {
    RESP_I     = 3'b000,
    RESP_SC    = 3'b001,
    RESP_UC    = 3'b010,
    RESP_SD    = 3'b011,
    RESP_I_PD  = 3'b100,
    RESP_SC_PD = 3'b101,
    RESP_UC_PD = 3'b110,
    RESP_SD_PD = 3'b111
  } resp_e;
  localparam resp_e RESP_UD_PD = RESP_UC_PD;

  typedef enum logic [RESPERR_W-1:0] {
    RESPERR_OK    = 2'b00,
    RESPERR_EXOK  = 2'b01,
    RESPERR_DERR  = 2'b10,
    RESPERR_NDERR = 2'b11
  } resperr_e;

  // Flits
  typedef struct packed {
    qos_t    qos;
    node_t   tgt_id;
    node_t   src_id;
    txn_t    txn_id;
    node_t   return_nid;
    txn_t    return_txn_id;
    resp_e   return_resp;
    req_op_e opcode;
    size_t   size;
    pa_t     addr;
    part_t   part_id;
    logic    allow_retry;
    class_t  pcrd_type;
    logic    exp_comp_ack;
    logic    excl;
    logic    snoop_me;
    logic    stash_nid_valid;
    node_t   stash_nid;
  } req_flit_t;

  typedef struct packed {
    qos_t     qos;
    node_t    tgt_id;
    node_t    src_id;
    txn_t     txn_id;
    rsp_op_e  opcode;
    resperr_e resp_err;
    resp_e    resp;
    resp_e    fwd_state;
    logic     data_pull;
    txn_t     dbid;
    class_t   pcrd_type;
    part_t    part_id;
  } rsp_flit_t;

  typedef struct packed {
    qos_t    qos;
    node_t   tgt_id;
    node_t   src_id;
    txn_t    txn_id;
    node_t   fwd_nid;
    txn_t    fwd_txn_id;
    snp_op_e opcode;
    line_t   addr;
    logic    do_not_go_to_sd;
    logic    ret_to_src;
  } snp_flit_t;

  typedef struct packed {
    qos_t     qos;
    node_t    tgt_id;
    node_t    src_id;
    txn_t     txn_id;
    node_t    home_nid;
    dat_op_e  opcode;
    resperr_e resp_err;
    resp_e    resp;
    resp_e    fwd_state;
    txn_t     dbid;
    dataid_t  data_id;
    be_t      be;
    data_t    data;
  } dat_flit_t;

  localparam int unsigned REQ_FLIT_W = $bits(req_flit_t);
  localparam int unsigned RSP_FLIT_W = $bits(rsp_flit_t);
  localparam int unsigned SNP_FLIT_W = $bits(snp_flit_t);
  localparam int unsigned DAT_FLIT_W = $bits(dat_flit_t);

  // Snoop filter entry and states
  typedef enum logic [SF_STATE_W-1:0] {
    SF_I = 2'd0,
    SF_S = 2'd1,
    SF_O = 2'd2,
    SF_U = 2'd3
  } sf_state_e;

  typedef struct packed {
    sf_tag_t   tag;
    sf_state_e state;
    rn_t       owner;
    rn_mask_t  presence;
  } sf_entry_t;

  typedef struct packed {
    logic [SF_SPARE_W-1:0] spare;
    sf_ecc_t ecc;
    sf_entry_t entry;
  } sf_word_t;

  // Error log codes
  typedef enum logic [3:0] {
    ERR_NONE           = 4'h0,
    ERR_BAD_OPCODE     = 4'h1,
    ERR_BAD_SIZE       = 4'h2,
    ERR_BAD_SLICE      = 4'h3,
    ERR_BAD_SOURCE     = 4'h4,
    ERR_MEM_READ       = 4'h5,
    ERR_MEM_WRITE      = 4'h6,
    ERR_SNOOP          = 4'h7,
    ERR_UNEXPECTED_RSP = 4'h8,
    ERR_UNEXPECTED_DAT = 4'h9,
    ERR_NO_CREDIT      = 4'ha,
    ERR_RETRY_OVERFLOW = 4'hb,
    ERR_SF_UNCORRECTABLE = 4'hc,
    ERR_SF_POISON_FULL = 4'hd
  } err_code_e;

  typedef struct packed {
    logic      valid;
    err_code_e code;
    node_t     src_id;
    pa_t       addr;
    txn_t      txn_id;
  } err_event_t;

  // Error event sources into the register file
  localparam int unsigned ERR_SRC_INGRESS = 0;
  localparam int unsigned ERR_SRC_TRACKER = 1;
  localparam int unsigned ERR_SRC_SNOOP = 2;
  localparam int unsigned ERR_SRC_MEMPORT = 3;
  localparam int unsigned ERR_SRC_SF = 4;
  localparam int unsigned ERR_SRC_DATABUF = 5;
  localparam int unsigned NUM_ERR_SRC = 6;

  // Configuration from ahn_regs
  typedef struct packed {
    logic [NUM_PART-1:0][ID_W-1:0] quota_min;
    logic [NUM_PART-1:0][ID_W-1:0] quota_max;
    logic [NUM_CLASS-1:0][3:0]     class_weight;
    logic [7:0]                    class_age_limit;
    logic [MEM_SLOTS_W-1:0]        mem_slots;
    logic [NUM_PART-1:0][15:0]     bucket_min_rate;
    logic [NUM_PART-1:0][15:0]     bucket_max_rate;
    logic [NUM_PART-1:0][7:0]      bucket_min_depth;
    logic [NUM_PART-1:0][7:0]      bucket_max_depth;
  } cfg_t;

  // Request class of an opcode
  typedef enum logic [2:0] {
    KIND_READ,
    KIND_DATALESS,
    KIND_COPYBACK,
    KIND_WRITE,
    KIND_ATOMIC,
    KIND_STASH,
    KIND_CREDIT,
    KIND_ILLEGAL
  } req_kind_e;

  function automatic req_kind_e req_kind(input req_op_e op);
    unique case (op)
      REQ_READ_SHARED,
      REQ_READ_CLEAN,
      REQ_READ_ONCE,
      REQ_READ_NO_SNP,
      REQ_READ_UNIQUE,
      REQ_READ_NOT_SHARED_DIRTY:
        req_kind = KIND_READ;
      REQ_CLEAN_SHARED,
      REQ_CLEAN_INVALID,
      REQ_MAKE_INVALID,
      REQ_CLEAN_UNIQUE,
      REQ_MAKE_UNIQUE,
      REQ_EVICT:
        req_kind = KIND_DATALESS;
      REQ_WRITE_CLEAN_FULL,
      REQ_WRITE_BACK_PTL,
      REQ_WRITE_BACK_FULL:
        req_kind = KIND_COPYBACK;
      REQ_WRITE_UNIQUE_PTL,
      REQ_WRITE_UNIQUE_FULL,
      REQ_WRITE_NO_SNP_PTL,
      REQ_WRITE_NO_SNP_FULL:
        req_kind = KIND_WRITE;
      REQ_ATOMIC_STORE_ADD,
      REQ_ATOMIC_STORE_CLR,
      REQ_ATOMIC_STORE_EOR,
      REQ_ATOMIC_STORE_SET,
      REQ_ATOMIC_STORE_SMAX,
      REQ_ATOMIC_STORE_SMIN,
      REQ_ATOMIC_STORE_UMAX,
      REQ_ATOMIC_STORE_UMIN,
      REQ_ATOMIC_LOAD_ADD,
      REQ_ATOMIC_LOAD_CLR,
      REQ_ATOMIC_LOAD_EOR,
      REQ_ATOMIC_LOAD_SET,
      REQ_ATOMIC_LOAD_SMAX,
      REQ_ATOMIC_LOAD_SMIN,
      REQ_ATOMIC_LOAD_UMAX,
      REQ_ATOMIC_LOAD_UMIN,
      REQ_ATOMIC_SWAP,
      REQ_ATOMIC_COMPARE:
        req_kind = KIND_ATOMIC;
      REQ_WRITE_UNIQUE_FULL_STASH,
      REQ_STASH_ONCE_UNIQUE,
      REQ_STASH_ONCE_SHARED:
        req_kind = KIND_STASH;
      REQ_PCRD_RETURN:
        req_kind = KIND_CREDIT;
      default:
        req_kind = KIND_ILLEGAL;
    endcase
  endfunction

  // Request flows built in this release of the RTL. Ingress answers every
  // other opcode with an error response.
  function automatic logic req_supported(input req_op_e op);
    req_supported = (req_kind(op) != KIND_ILLEGAL);
  endfunction

  // Field extractors take a whole field and use one slice of it
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic atomic_store(input req_op_e op);
    atomic_store = (op >= REQ_ATOMIC_STORE_ADD) && (op <= REQ_ATOMIC_STORE_UMIN);
  endfunction

  function automatic class_t qos_class(input qos_t qos);
    qos_class = qos[QOS_W-1-:CLASS_W];
  endfunction

  function automatic line_t pa_line(input pa_t pa);
    pa_line = pa[PA_W-1:LINE_OFFSET_W];
  endfunction

  function automatic logic [SLICE_W-1:0] line_slice(input line_t line);
    line_slice = line[SLICE_LSB-LINE_OFFSET_W+:SLICE_W];
  endfunction

  function automatic sf_set_t line_set(input line_t line);
    line_set = line[SF_SET_LSB-LINE_OFFSET_W+:SF_SET_W];
  endfunction

  function automatic sf_tag_t line_tag(input line_t line);
    line_tag = line[SF_TAG_LSB-LINE_OFFSET_W+:SF_TAG_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ------------------------------------------------------------------
  // Unit-to-unit interfaces. Each carries a valid beside it. Those marked
  // "ready" also carry a ready from the receiver; the others are sunk
  // every cycle.
  // ------------------------------------------------------------------

  // ingress -> tracker, hazard, databuf (no ready): an admitted request on its ID.
  // stash_valid marks a stash request whose target is a requester other than R.
  typedef struct packed {
    id_t     id;
    rn_t     rn;
    node_t   src_id;
    txn_t    txn_id;
    req_op_e opcode;
    size_t   size;
    pa_t     addr;
    qos_t    qos;
    part_t   part_id;
    logic    below_min;
    logic    exp_comp_ack;
    logic    excl;
    logic    snoop_me;
    logic    stash_nid_valid;
    node_t   stash_nid;
    logic    stash_valid;
    rn_t     stash_rn;
  } alloc_t;

  // tracker -> hazard, ingress, memport, binv (no ready): an ID is freed
  typedef struct packed {
    id_t   id;
    part_t part_id;
    class_t req_class;
  } retire_t;

  // Snoop filter operations
  typedef enum logic {
    SF_OP_LOOKUP = 1'b0,
    SF_OP_UPDATE = 1'b1
  } sf_op_e;

  // hazard -> sf (lookup, ready), tracker -> sf (update, ready). A stash
  // lookup with a valid target sets stash and carries the target in rn. An
  // update whose lookup was broadcast sets upd_record.
  typedef struct packed {
    sf_op_e    op;
    id_t       id;
    line_t     line;
    req_op_e   opcode;
    rn_t       rn;
    part_t     part_id;
    logic      below_min;
    sf_state_e upd_state;
    rn_t       upd_owner;
    rn_mask_t  upd_presence;
    logic      excl;
    logic      stash;
    logic      upd_record;
  } sf_req_t;

  // sf -> tracker, hazard (no ready): lookup result, update done or update to resend
  typedef struct packed {
    sf_op_e    op;
    id_t       id;
    logic      hit;
    sf_state_e state;
    rn_t       owner;
    rn_mask_t  presence;
    logic      broadcast;
    logic      dropped;
    logic      retry;
  } sf_rsp_t;

  // sf -> binv (no ready): victim moved out of the filter into a free slot
  typedef struct packed {
    binv_t     slot;
    line_t     line;
    sf_state_e state;
    rn_t       owner;
    rn_mask_t  presence;
  } victim_t;

  // binv -> sf: slot table for the S3 compare
  typedef struct packed {
    logic  valid;
    line_t line;
  } binv_slot_t;

  // binv -> hazard (no ready): search for a looked-up head on a line, answer next cycle
  typedef struct packed {
    binv_t slot;
    line_t line;
  } hazard_search_t;

  typedef struct packed {
    binv_t slot;
    logic  hit;
    id_t   id;
  } hazard_found_t;

  // tracker or binv -> snoop (ready): one snoop job per ID. A stash snoop goes
  // to stash_rn, which is also in targets, ahead of the other targets.
  typedef struct packed {
    id_t      id;
    line_t    line;
    snp_op_e  opcode;
    rn_mask_t targets;
    logic     fwd_valid;
    rn_t      fwd_rn;
    snp_op_e  fwd_opcode;
    node_t    fwd_nid;
    txn_t     fwd_txn_id;
    logic     ret_to_src;
    logic     do_not_go_to_sd;
    qos_t     qos;
    logic     stash_valid;
    rn_t      stash_rn;
    snp_op_e  stash_opcode;
  } snp_job_t;

  // snoop -> tracker, binv (no ready): every target of a job has answered
  typedef struct packed {
    id_t      id;
    rn_mask_t holders;
    logic     dirty_owner_valid;
    rn_t      dirty_owner;
    logic     data_valid;
    logic     data_full;
    logic     data_dirty;
    logic     fwded;
    resp_e    fwd_state;
    logic     data_pull;
    logic     err;
  } snp_done_t;

  // Memory operations
  typedef enum logic [1:0] {
    MEM_READ_DMT  = 2'd0,
    MEM_READ_HOME = 2'd1,
    MEM_WRITE_FULL = 2'd2,
    MEM_WRITE_PTL = 2'd3
  } mem_op_e;

  // tracker or binv -> memport (ready)
  typedef struct packed {
    id_t     id;
    mem_op_e op;
    line_t   line;
    part_t   part_id;
    qos_t    qos;
    node_t   return_nid;
    txn_t    return_txn_id;
    resp_e   return_resp;
    logic    bypass_tokens;
  } mem_req_t;

  // memport -> tracker, binv (no ready): a read reached the buffer or a write is confirmed
  typedef struct packed {
    id_t     id;
    mem_op_e op;
    logic    err;
  } mem_done_t;

  // Data buffer send port clients
  localparam int unsigned DB_CLIENT_TRACKER = 0;
  localparam int unsigned DB_CLIENT_MEMPORT = 1;
  localparam int unsigned DB_CLIENT_INGRESS = 2;
  localparam int unsigned DB_CLIENTS = 3;

  // Byte enables of a buffer send. WRITTEN marks every byte the line holds and
  // NO_MEMORY leaves out the bytes that came only from memory. A partial memory
  // write uses NO_MEMORY, since memory bytes either match memory already or are
  // bad after a failed home read.
  // ATOMIC sends the old target value of an atomic from its own row, with BE
  // on the target bytes only.
  typedef enum logic [1:0] {
    DAT_BE_ALL       = 2'd0,
    DAT_BE_WRITTEN   = 2'd1,
    DAT_BE_NO_MEMORY = 2'd2,
    DAT_BE_ATOMIC    = 2'd3
  } dat_be_e;

  // client -> databuf (ready): send both beats of a line on TXDAT
  typedef struct packed {
    id_t      id;
    node_t    tgt_id;
    txn_t     txn_id;
    dat_op_e  opcode;
    resp_e    resp;
    resperr_e resp_err;
    txn_t     dbid;
    qos_t     qos;
    dat_be_e  be_sel;
    logic     zero_data;
  } dat_send_t;

  // databuf -> clients (no ready): the last beat of a send left on TXDAT
  typedef struct packed {
    id_t  id;
    logic [$clog2(DB_CLIENTS)-1:0] client;
  } dat_sent_t;

  // databuf -> tracker, snoop, memport: what a line holds
  typedef struct packed {
    line_mask_t req_mask;
    line_mask_t snp_mask;
    line_mask_t mem_mask;
  } db_masks_t;

  // Filter status and control, sf <-> regs
  typedef struct packed {
    logic    valid;
    sf_set_t set;
    sf_way_t way;
  } sf_poison_t;

  typedef struct packed {
    logic                               init_done;
    logic                               corrected;
    logic                               uncorrectable;
    sf_poison_t [SF_POISON_ENTRIES-1:0] poison;
    logic                               poison_overflow;
  } sf_stat_t;

  typedef struct packed {
    logic       poison_clear;
    logic [1:0] poison_clear_index;
    logic       reinit;
  } sf_ctrl_t;

  // Retry and grant events, ingress -> regs
  typedef struct packed {
    logic   retry;
    class_t retry_class;
    logic   grant;
    class_t grant_class;
  } ingress_stat_t;

  // Flow events, tracker -> regs (no ready). Each is raised in at most one
  // place per cycle, so one bit of each is enough.
  typedef struct packed {
    logic excl_pass;
    logic excl_fail;
    logic atomic_done;
    logic stash_pulled;
    logic stash_declined;
  } flow_stat_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage

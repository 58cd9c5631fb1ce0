// Register file unit testbench
module tb_regs;
  import ahn_pkg::*;

  // Offsets, fields and reset values come from the software header through a
  // small C shim, so the test fails when the header and the RTL disagree.
  import "DPI-C" function int unsigned ahn_reg_constant(input string name);
  import "DPI-C" function int unsigned ahn_reg_offset(
    input string name,
    input int index
  );

  localparam longint WATCHDOG_CYCLES = 400000;
  localparam int unsigned WORDS = 1024;
  localparam int unsigned RANDOM_TRANSFERS = 20000;
  localparam int unsigned FLOW_COUNTERS = 5;

  typedef enum {
    R_NONE,
    R_QUOTA_MIN,
    R_QUOTA_MAX,
    R_CLASS_WEIGHT,
    R_CLASS_AGE_LIMIT,
    R_MEM_SLOTS,
    R_BUCKET_MIN_RATE,
    R_BUCKET_MAX_RATE,
    R_BUCKET_DEPTH,
    R_RETRY_COUNT,
    R_GRANT_COUNT,
    R_SF_CORRECTED_COUNT,
    R_SF_UNCORRECTABLE_COUNT,
    R_COUNT_CLEAR,
    R_FLOW_COUNT,
    R_SF_STATUS,
    R_SF_REINIT,
    R_SF_POISON_CLEAR,
    R_SF_POISON,
    R_ERR_STATUS,
    R_ERR_ENABLE,
    R_ERR_CLEAR,
    R_ERR_LOG_INFO,
    R_ERR_LOG_ADDR_LO,
    R_ERR_LOG_ADDR_HI,
    R_ERR_LOG_TXN,
    R_MON_TRACKERS,
    R_MON_READS,
    R_MON_WRITES,
    R_MON_CONTROL
  } reg_kind_e;

  logic                           clk;
  logic                           rst_n;
  logic                           psel;
  logic                           penable;
  logic                           pwrite;
  logic          [APB_ADDR_W-1:0] paddr;
  logic          [          31:0] pwdata;
  logic          [           3:0] pstrb;
  logic          [           2:0] pprot;
  logic                           pready;
  logic          [          31:0] prdata;
  logic                           pslverr;
  cfg_t                           cfg;
  err_event_t                     err          [NUM_ERR_SRC];
  ingress_stat_t                  ingress_stat;
  sf_stat_t                       sf_stat;
  flow_stat_t                     flow_stat;
  sf_ctrl_t                       sf_ctrl;
  logic [NUM_PART-1:0][ID_W-1:0]  mon_trackers;
  logic [NUM_PART-1:0][ID_W-1:0]  mon_trackers_peak;
  logic [NUM_PART-1:0][    31:0]  mon_reads;
  logic [NUM_PART-1:0][    31:0]  mon_writes;
  logic                           mon_snapshot;
  logic                           mon_clear;
  logic                           irq;

  ahn_regs dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_apb_psel    (psel),
      .i_apb_penable (penable),
      .i_apb_pwrite  (pwrite),
      .i_apb_paddr   (paddr),
      .i_apb_pwdata  (pwdata),
      .i_apb_pstrb   (pstrb),
      .i_apb_pprot   (pprot),
      .o_apb_pready  (pready),
      .o_apb_prdata  (prdata),
      .o_apb_pslverr (pslverr),
      .o_cfg         (cfg),
      .i_err         (err),
      .i_ingress_stat(ingress_stat),
      .i_sf_stat     (sf_stat),
      .i_flow_stat   (flow_stat),
      .o_sf_ctrl     (sf_ctrl),
      .i_mon_trackers     (mon_trackers),
      .i_mon_trackers_peak(mon_trackers_peak),
      .i_mon_reads        (mon_reads),
      .i_mon_writes       (mon_writes),
      .o_mon_snapshot     (mon_snapshot),
      .o_mon_clear        (mon_clear),
      .o_irq         (irq)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  longint watchdog_count = 0;
  always @(posedge clk) begin
    watchdog_count++;
    if (watchdog_count > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_regs: watchdog after %0d cycles", watchdog_count);
    end
  end

  // Register map from the header
  reg_kind_e   kind_at         [WORDS];
  int unsigned index_at        [WORDS];
  int unsigned mapped_offsets  [    $];
  int unsigned unmapped_offsets[    $];

  int unsigned QUOTA_MASK, QUOTA_MIN_RESET, QUOTA_MAX_RESET, QUOTA_MIN_SUM_MAX;
  int unsigned CLASS_WEIGHT_MASK, CLASS_WEIGHT_RESET, CLASS_AGE_LIMIT_MASK, CLASS_AGE_LIMIT_RESET;
  int unsigned MEM_SLOTS_MASK, MEM_SLOTS_RESET;
  int unsigned BUCKET_RATE_MASK, BUCKET_MIN_RATE_RESET, BUCKET_MAX_RATE_RESET;
  int unsigned
      BUCKET_DEPTH_MIN_SHIFT, BUCKET_DEPTH_MAX_SHIFT, BUCKET_DEPTH_MASK, BUCKET_DEPTH_RESET;
  int unsigned COUNT_CLEAR_INGRESS, COUNT_CLEAR_SF, COUNT_CLEAR_FLOW;
  int unsigned                      FLOW_COUNT_OFFSET   [FLOW_COUNTERS];
  int unsigned SF_STATUS_INIT_DONE, SF_STATUS_POISON_OVERFLOW, SF_REINIT_START;
  int unsigned SF_POISON_CLEAR_INDEX_MASK, SF_POISON_SET_SHIFT, SF_POISON_SET_MASK;
  int unsigned SF_POISON_WAY_SHIFT, SF_POISON_WAY_MASK, SF_POISON_VALID;
  int unsigned ERR_ENABLE_RESET, ERR_CLEAR_LOG, ERR_CODE_MASK;
  int unsigned LOG_CODE_SHIFT, LOG_CODE_MASK, LOG_UNIT_SHIFT, LOG_UNIT_MASK;
  int unsigned LOG_SRC_ID_SHIFT, LOG_SRC_ID_MASK, LOG_OVERFLOW, LOG_VALID;
  int unsigned LOG_ADDR_HI_MASK, LOG_TXN_MASK;
  int unsigned MON_CURRENT_SHIFT, MON_PEAK_SHIFT, MON_TRACKERS_MASK;
  int unsigned MON_CONTROL, MON_CONTROL_SNAPSHOT, MON_CONTROL_CLEAR;
  int unsigned                      CLASS_WEIGHT_SHIFT  [  NUM_CLASS];

  // Shadow model
  int unsigned                      quota_min           [   NUM_PART];
  int unsigned                      quota_max           [   NUM_PART];
  int unsigned                      class_weight;
  int unsigned                      class_age_limit;
  int unsigned                      mem_slots;
  int unsigned                      bucket_min_rate     [   NUM_PART];
  int unsigned                      bucket_max_rate     [   NUM_PART];
  int unsigned                      bucket_depth        [   NUM_PART];
  int unsigned                      retry_count         [  NUM_CLASS];
  int unsigned                      grant_count         [  NUM_CLASS];
  int unsigned                      sf_corrected;
  int unsigned                      sf_uncorrectable;
  int unsigned                      flow_count          [FLOW_COUNTERS];
  int unsigned                      err_status;
  int unsigned                      err_enable;
  bit                               log_valid;
  bit                               log_overflow;
  int unsigned                      log_code;
  int unsigned                      log_unit;
  int unsigned                      log_src_id;
  longint unsigned                  log_addr;
  int unsigned                      log_txn;
  bit                               expect_reinit;
  bit                               expect_mon_snapshot;
  bit                               expect_mon_clear;
  bit                               expect_poison_clear;
  int unsigned                      expect_poison_index;

  // Stimulus for the coming cycle
  bit                               next_psel;
  bit                               next_penable;
  bit                               next_pwrite;
  logic            [APB_ADDR_W-1:0] next_paddr;
  logic            [          31:0] next_pwdata;
  logic            [           3:0] next_pstrb;
  ingress_stat_t                    next_ingress;
  bit                               next_corrected;
  bit                               next_uncorrectable;
  flow_stat_t                       next_flow;
  err_event_t                       next_err            [NUM_ERR_SRC];

  // Bookkeeping
  longint                           cycle;
  int unsigned                      checks;
  string                            case_name;
  logic            [          31:0] seen_rdata;
  int unsigned                      setup_read_data;
  bit                               seen_error;

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      $fatal(1, "tb_regs: case %s, cycle %0d: %s", case_name, cycle, what);
    end
    checks++;
  endtask

  task automatic require(input bit ok, input string what);
    if (!ok) begin
      $fatal(1, "tb_regs: register map from the header: %s", what);
    end
  endtask

  function automatic int unsigned field(input int unsigned value, input int unsigned shift,
                                        input int unsigned mask);
    return (value >> shift) & mask;
  endfunction

  // Map construction
  task automatic add_register(input reg_kind_e kind, input int unsigned offset,
                              input int unsigned index);
    require(offset % 4 == 0 && offset < 4 * WORDS, $sformatf("offset %h", offset));
    require(kind_at[offset/4] == R_NONE, $sformatf("offset %h mapped twice", offset));
    kind_at[offset/4]  = kind;
    index_at[offset/4] = index;
  endtask

  task automatic add_indexed(input reg_kind_e kind, input string name, input int unsigned count);
    for (int unsigned index = 0; index < count; index++) begin
      add_register(kind, ahn_reg_offset(name, int'(index)), index);
    end
  endtask

  task automatic load_map();
    for (int word = 0; word < WORDS; word++) begin
      kind_at[word]  = R_NONE;
      index_at[word] = 0;
    end
    QUOTA_MASK = ahn_reg_constant("AHN_QUOTA_MASK");
    QUOTA_MIN_RESET = ahn_reg_constant("AHN_QUOTA_MIN_RESET");
    QUOTA_MAX_RESET = ahn_reg_constant("AHN_QUOTA_MAX_RESET");
    QUOTA_MIN_SUM_MAX = ahn_reg_constant("AHN_QUOTA_MIN_SUM_MAX");
    CLASS_WEIGHT_MASK = ahn_reg_constant("AHN_CLASS_WEIGHT_MASK");
    CLASS_WEIGHT_RESET = ahn_reg_constant("AHN_CLASS_WEIGHT_RESET");
    CLASS_AGE_LIMIT_MASK = ahn_reg_constant("AHN_CLASS_AGE_LIMIT_MASK");
    CLASS_AGE_LIMIT_RESET = ahn_reg_constant("AHN_CLASS_AGE_LIMIT_RESET");
    MEM_SLOTS_MASK = ahn_reg_constant("AHN_MEM_SLOTS_MASK");
    MEM_SLOTS_RESET = ahn_reg_constant("AHN_MEM_SLOTS_RESET");
    BUCKET_RATE_MASK = ahn_reg_constant("AHN_BUCKET_RATE_MASK");
    BUCKET_MIN_RATE_RESET = ahn_reg_constant("AHN_BUCKET_MIN_RATE_RESET");
    BUCKET_MAX_RATE_RESET = ahn_reg_constant("AHN_BUCKET_MAX_RATE_RESET");
    BUCKET_DEPTH_MIN_SHIFT = ahn_reg_constant("AHN_BUCKET_DEPTH_MIN_SHIFT");
    BUCKET_DEPTH_MAX_SHIFT = ahn_reg_constant("AHN_BUCKET_DEPTH_MAX_SHIFT");
    BUCKET_DEPTH_MASK = ahn_reg_constant("AHN_BUCKET_DEPTH_MASK");
    BUCKET_DEPTH_RESET = ahn_reg_constant("AHN_BUCKET_DEPTH_RESET");
    COUNT_CLEAR_INGRESS = ahn_reg_constant("AHN_COUNT_CLEAR_INGRESS");
    COUNT_CLEAR_SF = ahn_reg_constant("AHN_COUNT_CLEAR_SF");
    COUNT_CLEAR_FLOW = ahn_reg_constant("AHN_COUNT_CLEAR_FLOW");
    FLOW_COUNT_OFFSET[0] = ahn_reg_constant("AHN_EXCL_PASS_COUNT");
    FLOW_COUNT_OFFSET[1] = ahn_reg_constant("AHN_EXCL_FAIL_COUNT");
    FLOW_COUNT_OFFSET[2] = ahn_reg_constant("AHN_ATOMIC_COUNT");
    FLOW_COUNT_OFFSET[3] = ahn_reg_constant("AHN_STASH_PULLED_COUNT");
    FLOW_COUNT_OFFSET[4] = ahn_reg_constant("AHN_STASH_DECLINED_COUNT");
    SF_STATUS_INIT_DONE = ahn_reg_constant("AHN_SF_STATUS_INIT_DONE");
    SF_STATUS_POISON_OVERFLOW = ahn_reg_constant("AHN_SF_STATUS_POISON_OVERFLOW");
    SF_REINIT_START = ahn_reg_constant("AHN_SF_REINIT_START");
    SF_POISON_CLEAR_INDEX_MASK = ahn_reg_constant("AHN_SF_POISON_CLEAR_INDEX_MASK");
    SF_POISON_SET_SHIFT = ahn_reg_constant("AHN_SF_POISON_SET_SHIFT");
    SF_POISON_SET_MASK = ahn_reg_constant("AHN_SF_POISON_SET_MASK");
    SF_POISON_WAY_SHIFT = ahn_reg_constant("AHN_SF_POISON_WAY_SHIFT");
    SF_POISON_WAY_MASK = ahn_reg_constant("AHN_SF_POISON_WAY_MASK");
    SF_POISON_VALID = ahn_reg_constant("AHN_SF_POISON_VALID");
    ERR_ENABLE_RESET = ahn_reg_constant("AHN_ERR_ENABLE_RESET");
    ERR_CLEAR_LOG = ahn_reg_constant("AHN_ERR_CLEAR_LOG");
    ERR_CODE_MASK = ahn_reg_constant("AHN_ERR_CODE_MASK");
    LOG_CODE_SHIFT = ahn_reg_constant("AHN_ERR_LOG_CODE_SHIFT");
    LOG_CODE_MASK = ahn_reg_constant("AHN_ERR_LOG_CODE_MASK");
    LOG_UNIT_SHIFT = ahn_reg_constant("AHN_ERR_LOG_UNIT_SHIFT");
    LOG_UNIT_MASK = ahn_reg_constant("AHN_ERR_LOG_UNIT_MASK");
    LOG_SRC_ID_SHIFT = ahn_reg_constant("AHN_ERR_LOG_SRC_ID_SHIFT");
    LOG_SRC_ID_MASK = ahn_reg_constant("AHN_ERR_LOG_SRC_ID_MASK");
    LOG_OVERFLOW = ahn_reg_constant("AHN_ERR_LOG_OVERFLOW");
    LOG_VALID = ahn_reg_constant("AHN_ERR_LOG_VALID");
    LOG_ADDR_HI_MASK = ahn_reg_constant("AHN_ERR_LOG_ADDR_HI_MASK");
    LOG_TXN_MASK = ahn_reg_constant("AHN_ERR_LOG_TXN_MASK");
    MON_CURRENT_SHIFT = ahn_reg_constant("AHN_MON_TRACKERS_CURRENT_SHIFT");
    MON_PEAK_SHIFT = ahn_reg_constant("AHN_MON_TRACKERS_PEAK_SHIFT");
    MON_TRACKERS_MASK = ahn_reg_constant("AHN_MON_TRACKERS_MASK");
    MON_CONTROL = ahn_reg_constant("AHN_MON_CONTROL");
    MON_CONTROL_SNAPSHOT = ahn_reg_constant("AHN_MON_CONTROL_SNAPSHOT");
    MON_CONTROL_CLEAR = ahn_reg_constant("AHN_MON_CONTROL_CLEAR");
    for (int c = 0; c < NUM_CLASS; c++) begin
      CLASS_WEIGHT_SHIFT[c] = ahn_reg_offset("AHN_CLASS_WEIGHT_SHIFT", c);
    end

    add_indexed(R_QUOTA_MIN, "AHN_QUOTA_MIN", NUM_PART);
    add_indexed(R_QUOTA_MAX, "AHN_QUOTA_MAX", NUM_PART);
    add_register(R_CLASS_WEIGHT, ahn_reg_constant("AHN_CLASS_WEIGHT"), 0);
    add_register(R_CLASS_AGE_LIMIT, ahn_reg_constant("AHN_CLASS_AGE_LIMIT"), 0);
    add_register(R_MEM_SLOTS, ahn_reg_constant("AHN_MEM_SLOTS"), 0);
    add_indexed(R_BUCKET_MIN_RATE, "AHN_BUCKET_MIN_RATE", NUM_PART);
    add_indexed(R_BUCKET_MAX_RATE, "AHN_BUCKET_MAX_RATE", NUM_PART);
    add_indexed(R_BUCKET_DEPTH, "AHN_BUCKET_DEPTH", NUM_PART);
    add_indexed(R_RETRY_COUNT, "AHN_RETRY_COUNT", NUM_CLASS);
    add_indexed(R_GRANT_COUNT, "AHN_GRANT_COUNT", NUM_CLASS);
    add_register(R_SF_CORRECTED_COUNT, ahn_reg_constant("AHN_SF_CORRECTED_COUNT"), 0);
    add_register(R_SF_UNCORRECTABLE_COUNT, ahn_reg_constant("AHN_SF_UNCORRECTABLE_COUNT"), 0);
    add_register(R_COUNT_CLEAR, ahn_reg_constant("AHN_COUNT_CLEAR"), 0);
    for (int n = 0; n < FLOW_COUNTERS; n++) begin
      add_register(R_FLOW_COUNT, FLOW_COUNT_OFFSET[n], n);
    end
    add_register(R_SF_STATUS, ahn_reg_constant("AHN_SF_STATUS"), 0);
    add_register(R_SF_REINIT, ahn_reg_constant("AHN_SF_REINIT"), 0);
    add_register(R_SF_POISON_CLEAR, ahn_reg_constant("AHN_SF_POISON_CLEAR"), 0);
    add_indexed(R_SF_POISON, "AHN_SF_POISON", ahn_reg_constant("AHN_SF_POISON_ENTRIES"));
    add_register(R_ERR_STATUS, ahn_reg_constant("AHN_ERR_STATUS"), 0);
    add_register(R_ERR_ENABLE, ahn_reg_constant("AHN_ERR_ENABLE"), 0);
    add_register(R_ERR_CLEAR, ahn_reg_constant("AHN_ERR_CLEAR"), 0);
    add_register(R_ERR_LOG_INFO, ahn_reg_constant("AHN_ERR_LOG_INFO"), 0);
    add_register(R_ERR_LOG_ADDR_LO, ahn_reg_constant("AHN_ERR_LOG_ADDR_LO"), 0);
    add_register(R_ERR_LOG_ADDR_HI, ahn_reg_constant("AHN_ERR_LOG_ADDR_HI"), 0);
    add_register(R_ERR_LOG_TXN, ahn_reg_constant("AHN_ERR_LOG_TXN"), 0);
    add_indexed(R_MON_TRACKERS, "AHN_MON_TRACKERS", NUM_PART);
    add_indexed(R_MON_READS, "AHN_MON_READS", NUM_PART);
    add_indexed(R_MON_WRITES, "AHN_MON_WRITES", NUM_PART);
    add_register(R_MON_CONTROL, ahn_reg_constant("AHN_MON_CONTROL"), 0);

    for (int word = 0; word < WORDS; word++) begin
      if (kind_at[word] == R_NONE) begin
        unmapped_offsets.push_back(4 * word);
      end else begin
        mapped_offsets.push_back(4 * word);
      end
    end

    // Error codes and units of the header against the package
    require(ahn_reg_constant("AHN_ERR_BAD_OPCODE") == ERR_BAD_OPCODE, "AHN_ERR_BAD_OPCODE");
    require(ahn_reg_constant("AHN_ERR_BAD_SIZE") == ERR_BAD_SIZE, "AHN_ERR_BAD_SIZE");
    require(ahn_reg_constant("AHN_ERR_BAD_SLICE") == ERR_BAD_SLICE, "AHN_ERR_BAD_SLICE");
    require(ahn_reg_constant("AHN_ERR_BAD_SOURCE") == ERR_BAD_SOURCE, "AHN_ERR_BAD_SOURCE");
    require(ahn_reg_constant("AHN_ERR_MEM_READ") == ERR_MEM_READ, "AHN_ERR_MEM_READ");
    require(ahn_reg_constant("AHN_ERR_MEM_WRITE") == ERR_MEM_WRITE, "AHN_ERR_MEM_WRITE");
    require(ahn_reg_constant("AHN_ERR_SNOOP") == ERR_SNOOP, "AHN_ERR_SNOOP");
    require(ahn_reg_constant("AHN_ERR_UNEXPECTED_RSP") == ERR_UNEXPECTED_RSP,
            "AHN_ERR_UNEXPECTED_RSP");
    require(ahn_reg_constant("AHN_ERR_UNEXPECTED_DAT") == ERR_UNEXPECTED_DAT,
            "AHN_ERR_UNEXPECTED_DAT");
    require(ahn_reg_constant("AHN_ERR_NO_CREDIT") == ERR_NO_CREDIT, "AHN_ERR_NO_CREDIT");
    require(ahn_reg_constant("AHN_ERR_RETRY_OVERFLOW") == ERR_RETRY_OVERFLOW,
            "AHN_ERR_RETRY_OVERFLOW");
    require(ahn_reg_constant("AHN_ERR_SF_UNCORRECTABLE") == ERR_SF_UNCORRECTABLE,
            "AHN_ERR_SF_UNCORRECTABLE");
    require(ahn_reg_constant("AHN_ERR_SF_POISON_FULL") == ERR_SF_POISON_FULL,
            "AHN_ERR_SF_POISON_FULL");
    require(ahn_reg_constant("AHN_ERR_UNIT_INGRESS") == ERR_SRC_INGRESS, "AHN_ERR_UNIT_INGRESS");
    require(ahn_reg_constant("AHN_ERR_UNIT_TRACKER") == ERR_SRC_TRACKER, "AHN_ERR_UNIT_TRACKER");
    require(ahn_reg_constant("AHN_ERR_UNIT_SNOOP") == ERR_SRC_SNOOP, "AHN_ERR_UNIT_SNOOP");
    require(ahn_reg_constant("AHN_ERR_UNIT_MEMPORT") == ERR_SRC_MEMPORT, "AHN_ERR_UNIT_MEMPORT");
    require(ahn_reg_constant("AHN_ERR_UNIT_SF") == ERR_SRC_SF, "AHN_ERR_UNIT_SF");
    require(ahn_reg_constant("AHN_ERR_UNIT_DATABUF") == ERR_SRC_DATABUF, "AHN_ERR_UNIT_DATABUF");
  endtask

  function automatic reg_kind_e kind_of(input logic [APB_ADDR_W-1:0] offset);
    return kind_at[offset[APB_ADDR_W-1:2]];
  endfunction

  function automatic int unsigned index_of(input logic [APB_ADDR_W-1:0] offset);
    return index_at[offset[APB_ADDR_W-1:2]];
  endfunction

  function automatic bit is_read_only(input reg_kind_e kind);
    return kind inside {R_RETRY_COUNT, R_GRANT_COUNT, R_SF_CORRECTED_COUNT, R_SF_UNCORRECTABLE_COUNT,
                        R_FLOW_COUNT, R_SF_STATUS, R_SF_POISON, R_ERR_STATUS, R_ERR_LOG_INFO, R_ERR_LOG_ADDR_LO,
                        R_ERR_LOG_ADDR_HI, R_ERR_LOG_TXN, R_MON_TRACKERS, R_MON_READS,
                        R_MON_WRITES};
  endfunction

  function automatic bit is_write_only(input reg_kind_e kind);
    return kind inside {R_COUNT_CLEAR, R_SF_REINIT, R_SF_POISON_CLEAR, R_ERR_CLEAR, R_MON_CONTROL};
  endfunction

  // Model
  function automatic void model_reset();
    for (int p = 0; p < NUM_PART; p++) begin
      quota_min[p] = QUOTA_MIN_RESET;
      quota_max[p] = QUOTA_MAX_RESET;
      bucket_min_rate[p] = BUCKET_MIN_RATE_RESET;
      bucket_max_rate[p] = BUCKET_MAX_RATE_RESET;
      bucket_depth[p] = BUCKET_DEPTH_RESET;
    end
    class_weight = CLASS_WEIGHT_RESET;
    class_age_limit = CLASS_AGE_LIMIT_RESET;
    mem_slots = MEM_SLOTS_RESET;
    for (int c = 0; c < NUM_CLASS; c++) begin
      retry_count[c] = 0;
      grant_count[c] = 0;
    end
    sf_corrected = 0;
    sf_uncorrectable = 0;
    for (int n = 0; n < FLOW_COUNTERS; n++) begin
      flow_count[n] = 0;
    end
    err_status = 0;
    err_enable = ERR_ENABLE_RESET;
    log_valid = 1'b0;
    log_overflow = 1'b0;
    log_code = 0;
    log_unit = 0;
    log_src_id = 0;
    log_addr = 0;
    log_txn = 0;
    expect_reinit = 1'b0;
    expect_poison_clear = 1'b0;
    expect_mon_snapshot = 1'b0;
    expect_mon_clear = 1'b0;
  endfunction

  function automatic int unsigned model_read(input reg_kind_e kind, input int unsigned index);
    case (kind)
      R_QUOTA_MIN: return quota_min[index];
      R_QUOTA_MAX: return quota_max[index];
      R_CLASS_WEIGHT: return class_weight;
      R_CLASS_AGE_LIMIT: return class_age_limit;
      R_MEM_SLOTS: return mem_slots;
      R_BUCKET_MIN_RATE: return bucket_min_rate[index];
      R_BUCKET_MAX_RATE: return bucket_max_rate[index];
      R_BUCKET_DEPTH: return bucket_depth[index];
      R_RETRY_COUNT: return retry_count[index];
      R_GRANT_COUNT: return grant_count[index];
      R_SF_CORRECTED_COUNT: return sf_corrected;
      R_SF_UNCORRECTABLE_COUNT: return sf_uncorrectable;
      R_FLOW_COUNT: return flow_count[index];
      R_SF_STATUS:
      return (sf_stat.init_done ? SF_STATUS_INIT_DONE : 0)
          | (sf_stat.poison_overflow ? SF_STATUS_POISON_OVERFLOW : 0);
      R_SF_POISON:
      return (sf_stat.poison[index].valid ? SF_POISON_VALID : 0)
          | ((int'(sf_stat.poison[index].set) & SF_POISON_SET_MASK) << SF_POISON_SET_SHIFT)
          | ((int'(sf_stat.poison[index].way) & SF_POISON_WAY_MASK) << SF_POISON_WAY_SHIFT);
      R_ERR_STATUS: return err_status;
      R_ERR_ENABLE: return err_enable;
      R_ERR_LOG_INFO:
      return (log_valid ? LOG_VALID : 0) | (log_overflow ? LOG_OVERFLOW : 0)
          | ((log_code & LOG_CODE_MASK) << LOG_CODE_SHIFT)
          | ((log_unit & LOG_UNIT_MASK) << LOG_UNIT_SHIFT)
          | ((log_src_id & LOG_SRC_ID_MASK) << LOG_SRC_ID_SHIFT);
      R_ERR_LOG_ADDR_LO: return log_addr[31:0];
      R_ERR_LOG_ADDR_HI: return int'(log_addr >> 32) & LOG_ADDR_HI_MASK;
      R_ERR_LOG_TXN: return log_txn & LOG_TXN_MASK;
      R_MON_TRACKERS:
      return ((int'(mon_trackers[index]) & MON_TRACKERS_MASK) << MON_CURRENT_SHIFT)
          | ((int'(mon_trackers_peak[index]) & MON_TRACKERS_MASK) << MON_PEAK_SHIFT);
      R_MON_READS: return mon_reads[index];
      R_MON_WRITES: return mon_writes[index];
      default: return 0;
    endcase
  endfunction

  // Effects of an accepted write that act in the same cycle as events
  bit          pending_clear_ingress;
  bit          pending_clear_sf;
  bit          pending_clear_flow;
  int unsigned pending_status_clear;
  bit          pending_log_clear;

  // Returns the expected PSLVERR of a write and applies it when accepted
  function automatic bit model_write(input reg_kind_e kind, input int unsigned index,
                                     input int unsigned data, input logic [3:0] strb);
    int unsigned mask = 0;
    int unsigned merged;
    int unsigned value;
    int unsigned sum;
    for (int lane = 0; lane < 4; lane++) begin
      if (strb[lane]) begin
        mask |= 32'hff << (8 * lane);
      end
    end
    merged = (model_read(kind, index) & ~mask) | (data & mask);
    if (kind == R_NONE || is_read_only(kind)) begin
      return 1'b1;
    end
    case (kind)
      R_QUOTA_MIN: begin
        value = merged & QUOTA_MASK;
        sum   = value;
        for (int p = 0; p < NUM_PART; p++) begin
          if (p != index) begin
            sum += quota_min[p];
          end
        end
        if (sum > QUOTA_MIN_SUM_MAX || value > quota_max[index]) begin
          return 1'b1;
        end
        quota_min[index] = value;
      end
      R_QUOTA_MAX: begin
        value = merged & QUOTA_MASK;
        if (value == 0 || value < quota_min[index]) begin
          return 1'b1;
        end
        quota_max[index] = value;
      end
      R_CLASS_WEIGHT: begin
        class_weight = 0;
        for (int c = 0; c < NUM_CLASS; c++) begin
          class_weight |= merged & (CLASS_WEIGHT_MASK << CLASS_WEIGHT_SHIFT[c]);
        end
      end
      R_CLASS_AGE_LIMIT: class_age_limit = merged & CLASS_AGE_LIMIT_MASK;
      R_MEM_SLOTS: begin
        value = merged & MEM_SLOTS_MASK;
        if (value == 0) begin
          return 1'b1;
        end
        mem_slots = value;
      end
      R_BUCKET_MIN_RATE: bucket_min_rate[index] = merged & BUCKET_RATE_MASK;
      R_BUCKET_MAX_RATE: begin
        value = merged & BUCKET_RATE_MASK;
        if (value == 0) begin
          return 1'b1;
        end
        bucket_max_rate[index] = value;
      end
      R_BUCKET_DEPTH: begin
        if (field(merged, BUCKET_DEPTH_MAX_SHIFT, BUCKET_DEPTH_MASK) == 0) begin
          return 1'b1;
        end
        bucket_depth[index] = merged & ((BUCKET_DEPTH_MASK << BUCKET_DEPTH_MIN_SHIFT)
                                        | (BUCKET_DEPTH_MASK << BUCKET_DEPTH_MAX_SHIFT));
      end
      R_COUNT_CLEAR: begin
        pending_clear_ingress = (merged & COUNT_CLEAR_INGRESS) != 0;
        pending_clear_sf = (merged & COUNT_CLEAR_SF) != 0;
        pending_clear_flow = (merged & COUNT_CLEAR_FLOW) != 0;
      end
      R_SF_REINIT: expect_reinit = (merged & SF_REINIT_START) != 0;
      R_MON_CONTROL: begin
        expect_mon_snapshot = (merged & MON_CONTROL_SNAPSHOT) != 0;
        expect_mon_clear = (merged & MON_CONTROL_CLEAR) != 0;
      end
      R_SF_POISON_CLEAR: begin
        expect_poison_clear = strb[0];
        if (strb[0]) begin
          expect_poison_index = merged & SF_POISON_CLEAR_INDEX_MASK;
        end
      end
      R_ERR_ENABLE: err_enable = merged & ERR_CODE_MASK;
      R_ERR_CLEAR: begin
        pending_status_clear = merged & ERR_CODE_MASK;
        pending_log_clear = (merged & ERR_CLEAR_LOG) != 0;
      end
      default: ;
    endcase
    return 1'b0;
  endfunction

  // Events of one cycle, after the clears of a write in the same cycle
  function automatic void model_events();
    int reported = 0;
    for (int c = 0; c < NUM_CLASS; c++) begin
      if (pending_clear_ingress) begin
        retry_count[c] = 0;
        grant_count[c] = 0;
      end
      if (next_ingress.retry && next_ingress.retry_class == c) begin
        retry_count[c]++;
      end
      if (next_ingress.grant && next_ingress.grant_class == c) begin
        grant_count[c]++;
      end
    end
    if (pending_clear_sf) begin
      sf_corrected = 0;
      sf_uncorrectable = 0;
    end
    sf_corrected += int'(next_corrected);
    sf_uncorrectable += int'(next_uncorrectable);
    for (int n = 0; n < FLOW_COUNTERS; n++) begin
      if (pending_clear_flow) begin
        flow_count[n] = 0;
      end
    end
    flow_count[0] += int'(next_flow.excl_pass);
    flow_count[1] += int'(next_flow.excl_fail);
    flow_count[2] += int'(next_flow.atomic_done);
    flow_count[3] += int'(next_flow.stash_pulled);
    flow_count[4] += int'(next_flow.stash_declined);

    err_status &= ~pending_status_clear;
    if (pending_log_clear) begin
      log_valid = 1'b0;
      log_overflow = 1'b0;
    end
    for (int s = 0; s < NUM_ERR_SRC; s++) begin
      if (next_err[s].valid) begin
        err_status |= ahn_reg_offset("AHN_ERR_BIT", int'(next_err[s].code)) & ERR_CODE_MASK;
        if (!log_valid) begin
          log_valid = 1'b1;
          log_code = next_err[s].code;
          log_unit = s;
          log_src_id = next_err[s].src_id;
          log_addr = next_err[s].addr;
          log_txn = next_err[s].txn_id;
        end else begin
          log_overflow = 1'b1;
        end
        reported++;
      end
    end

    pending_clear_ingress = 1'b0;
    pending_clear_sf = 1'b0;
    pending_clear_flow = 1'b0;
    pending_status_clear = 0;
    pending_log_clear = 1'b0;
  endfunction

  function automatic void clear_events();
    next_ingress = '0;
    next_corrected = 1'b0;
    next_uncorrectable = 1'b0;
    next_flow = '0;
    for (int s = 0; s < NUM_ERR_SRC; s++) begin
      next_err[s] = '0;
    end
  endfunction

  // An exclusive either passes or fails, so the two never come together
  function automatic flow_stat_t random_flow();
    flow_stat_t flow = flow_stat_t'($urandom());
    if (flow.excl_pass) begin
      flow.excl_fail = 1'b0;
    end
    return flow;
  endfunction

  function automatic err_event_t random_error();
    err_event_t event_value;
    event_value.valid  = 1'b1;
    event_value.code   = err_code_e'($urandom_range(13, 1));
    event_value.src_id = node_t'($urandom());
    event_value.addr   = pa_t'({$urandom(), $urandom()});
    event_value.txn_id = txn_t'($urandom());
    return event_value;
  endfunction

  // Outputs that follow the state, checked at the start of every cycle and
  // counted as one check
  task automatic check_state();
    int unsigned checks_before = checks;
    for (int p = 0; p < NUM_PART; p++) begin
      check(cfg.quota_min[p] == quota_min[p], $sformatf(
            "cfg quota_min[%0d] expected %0d seen %0d", p, quota_min[p], cfg.quota_min[p]));
      check(cfg.quota_max[p] == quota_max[p], $sformatf(
            "cfg quota_max[%0d] expected %0d seen %0d", p, quota_max[p], cfg.quota_max[p]));
      check(cfg.bucket_min_rate[p] == bucket_min_rate[p], $sformatf("cfg bucket_min_rate[%0d]", p));
      check(cfg.bucket_max_rate[p] == bucket_max_rate[p], $sformatf("cfg bucket_max_rate[%0d]", p));
      check(cfg.bucket_min_depth[p] == field(
            bucket_depth[p], BUCKET_DEPTH_MIN_SHIFT, BUCKET_DEPTH_MASK), $sformatf(
            "cfg bucket_min_depth[%0d]", p));
      check(cfg.bucket_max_depth[p] == field(
            bucket_depth[p], BUCKET_DEPTH_MAX_SHIFT, BUCKET_DEPTH_MASK), $sformatf(
            "cfg bucket_max_depth[%0d]", p));
    end
    for (int c = 0; c < NUM_CLASS; c++) begin
      check(cfg.class_weight[c] == field(class_weight, CLASS_WEIGHT_SHIFT[c], CLASS_WEIGHT_MASK),
            $sformatf("cfg class_weight[%0d]", c));
    end
    check(cfg.class_age_limit == class_age_limit, "cfg class_age_limit");
    check(cfg.mem_slots == mem_slots, "cfg mem_slots");
    check(irq == ((err_status & err_enable) != 0), $sformatf(
          "irq expected %0b seen %0b", (err_status & err_enable) != 0, irq));
    check(sf_ctrl.reinit == expect_reinit, $sformatf(
          "reinit pulse expected %0b seen %0b", expect_reinit, sf_ctrl.reinit));
    check(sf_ctrl.poison_clear == expect_poison_clear, $sformatf(
          "poison clear pulse expected %0b seen %0b", expect_poison_clear, sf_ctrl.poison_clear));
    if (expect_poison_clear) begin
      check(sf_ctrl.poison_clear_index == expect_poison_index, "poison clear index");
    end
    check(mon_snapshot == expect_mon_snapshot, $sformatf(
          "monitor snapshot pulse expected %0b seen %0b", expect_mon_snapshot, mon_snapshot));
    check(mon_clear == expect_mon_clear, $sformatf(
          "monitor clear pulse expected %0b seen %0b", expect_mon_clear, mon_clear));
    expect_reinit = 1'b0;
    expect_poison_clear = 1'b0;
    expect_mon_snapshot = 1'b0;
    expect_mon_clear = 1'b0;
    checks = checks_before + 1;
  endtask

  // One clock cycle. The body runs in the single engine process below, which
  // keeps one copy of the model code in the build.
  int unsigned tick_requests = 0;
  int unsigned tick_done = 0;

  task automatic tick();
    tick_requests++;
    wait (tick_done == tick_requests);
  endtask

  initial begin
    forever begin
      wait (tick_requests != tick_done);
      cycle_body();
      tick_done++;
    end
  end

  task automatic cycle_body();
    check_state();

    psel = next_psel;
    penable = next_penable;
    pwrite = next_pwrite;
    paddr = next_paddr;
    pwdata = next_pwdata;
    pstrb = next_pstrb;
    pprot = 3'($urandom());
    ingress_stat = next_ingress;
    sf_stat.corrected = next_corrected;
    sf_stat.uncorrectable = next_uncorrectable;
    flow_stat = next_flow;
    err = next_err;
    #1;

    check(pready, "PREADY low out of reset");

    // Read data is the register as it stood in the setup cycle
    if (next_psel && !next_penable) begin
      setup_read_data = model_read(kind_of(next_paddr), index_of(next_paddr));
    end

    if (next_psel && next_penable) begin
      reg_kind_e kind = kind_of(next_paddr);
      int unsigned index = index_of(next_paddr);
      bit expect_error;
      if (next_pwrite) begin
        expect_error = model_write(kind, index, next_pwdata, next_pstrb);
      end else begin
        int unsigned expect_data = setup_read_data;
        expect_error = (kind == R_NONE);
        if (!expect_error) begin
          check(prdata == expect_data, $sformatf(
                "read of %h (%s) expected %h seen %h", next_paddr, kind.name(), expect_data, prdata
                ));
        end
      end
      check(pslverr == expect_error, $sformatf(
            "%s of %h (%s) PSLVERR expected %0b seen %0b",
            next_pwrite ? "write" : "read",
            next_paddr,
            kind.name(),
            expect_error,
            pslverr
            ));
      seen_rdata = prdata;
      seen_error = pslverr;
    end else begin
      check(!pslverr, "PSLVERR outside an access phase");
    end
    model_events();
    clear_events();

    @(negedge clk);
    cycle++;
  endtask

  task automatic apb_transfer(input bit write, input logic [APB_ADDR_W-1:0] offset,
                              input logic [31:0] data, input logic [3:0] strb);
    next_psel = 1'b1;
    next_penable = 1'b0;
    next_pwrite = write;
    next_paddr = offset;
    next_pwdata = data;
    next_pstrb = write ? strb : 4'b0000;
    tick();
    next_penable = 1'b1;
    tick();
    next_psel = 1'b0;
    next_penable = 1'b0;
    next_paddr = APB_ADDR_W'($urandom());
    next_pwdata = $urandom();
  endtask

  task automatic apb_write(input logic [APB_ADDR_W-1:0] offset, input logic [31:0] data);
    apb_transfer(1'b1, offset, data, 4'b1111);
  endtask

  task automatic apb_read(input logic [APB_ADDR_W-1:0] offset);
    apb_transfer(1'b0, offset, $urandom(), 4'b0000);
  endtask

  task automatic expect_write(input logic [APB_ADDR_W-1:0] offset, input logic [31:0] data,
                              input bit refused);
    apb_write(offset, data);
    check(seen_error == refused, $sformatf(
          "write %h to %h: PSLVERR expected %0b", data, offset, refused));
  endtask

  task automatic expect_read(input logic [APB_ADDR_W-1:0] offset, input logic [31:0] data);
    apb_read(offset);
    check(!seen_error && seen_rdata == data, $sformatf(
          "read of %h expected %h seen %h (PSLVERR %0b)", offset, data, seen_rdata, seen_error));
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) begin
      tick();
    end
  endtask

  // Reset, with PREADY, the interrupt and the commands checked low throughout
  task automatic reset_for(input int cycles);
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    repeat (cycles) begin
      #1;
      check(!pready && !irq, "PREADY or interrupt high during reset");
      @(negedge clk);
      cycle++;
      check(!irq && !sf_ctrl.reinit && !sf_ctrl.poison_clear, "outputs active during reset");
    end
    model_reset();
    next_psel = 1'b0;
    next_penable = 1'b0;
    rst_n = 1'b1;
  endtask

  // Directed cases
  task automatic case_reset_values();
    case_name = "reset_values";
    foreach (mapped_offsets[index]) begin
      apb_read(mapped_offsets[index]);
      check(!seen_error, $sformatf(
            "read of mapped offset %h answered PSLVERR", mapped_offsets[index]));
    end
    expect_read(ahn_reg_offset("AHN_QUOTA_MAX", 7), QUOTA_MAX_RESET);
    expect_read(ahn_reg_offset("AHN_BUCKET_DEPTH", 15), BUCKET_DEPTH_RESET);
    expect_read(ahn_reg_constant("AHN_ERR_ENABLE"), ERR_ENABLE_RESET);
    expect_read(ahn_reg_constant("AHN_CLASS_WEIGHT"), CLASS_WEIGHT_RESET);
  endtask

  // A transfer whose setup phase is in the first cycle after reset
  task automatic case_first_access();
    logic [APB_ADDR_W-1:0] age = ahn_reg_constant("AHN_CLASS_AGE_LIMIT");
    case_name = "first_access";
    reset_for(3);
    expect_read(ahn_reg_offset("AHN_QUOTA_MAX", 3), QUOTA_MAX_RESET);
    reset_for(2);
    expect_write(age, 32'h5a, 1'b0);
    expect_read(age, 32'h5a);
    reset_for(1);
    expect_read(age, CLASS_AGE_LIMIT_RESET);
  endtask

  task automatic case_refusals();
    logic [APB_ADDR_W-1:0] min0 = ahn_reg_offset("AHN_QUOTA_MIN", 0);
    logic [APB_ADDR_W-1:0] min1 = ahn_reg_offset("AHN_QUOTA_MIN", 1);
    logic [APB_ADDR_W-1:0] min2 = ahn_reg_offset("AHN_QUOTA_MIN", 2);
    logic [APB_ADDR_W-1:0] min3 = ahn_reg_offset("AHN_QUOTA_MIN", 3);
    logic [APB_ADDR_W-1:0] max0 = ahn_reg_offset("AHN_QUOTA_MAX", 0);
    logic [APB_ADDR_W-1:0] depth5 = ahn_reg_offset("AHN_BUCKET_DEPTH", 5);
    case_name = "refusals";
    reset_for(2);

    // Maximum against zero and the minimum
    expect_write(max0, 0, 1'b1);
    expect_read(max0, QUOTA_MAX_RESET);
    expect_write(min0, 10, 1'b0);
    expect_write(max0, 9, 1'b1);
    expect_write(max0, 10, 1'b0);
    expect_write(min0, 11, 1'b1);
    expect_read(min0, 10);
    expect_write(max0, 84, 1'b0);

    // Sum of minimums
    expect_write(min0, 40, 1'b0);
    expect_write(min1, 40, 1'b0);
    expect_write(min2, 5, 1'b1);
    expect_write(min2, 4, 1'b0);
    expect_write(min3, 1, 1'b1);
    expect_write(min0, 39, 1'b0);
    expect_write(min3, 1, 1'b0);
    expect_read(min3, 1);

    // Upper bits are reserved, so 0x80 writes a maximum of zero
    expect_write(max0, 32'h80, 1'b1);

    // Strobes: a write that leaves the field alone is not refused
    apb_transfer(1'b1, max0, 32'h0000_0000, 4'b0010);
    check(!seen_error, "strobed write outside the field");
    expect_read(max0, 84);
    apb_transfer(1'b1, max0, 32'h0000_0000, 4'b0001);
    check(seen_error, "strobed zero maximum");

    // Memory slots and buckets
    expect_write(ahn_reg_constant("AHN_MEM_SLOTS"), 0, 1'b1);
    expect_write(ahn_reg_constant("AHN_MEM_SLOTS"), 45, 1'b0);
    expect_write(ahn_reg_offset("AHN_BUCKET_MAX_RATE", 5), 0, 1'b1);
    expect_write(ahn_reg_offset("AHN_BUCKET_MAX_RATE", 5), 1, 1'b0);
    expect_write(ahn_reg_offset("AHN_BUCKET_MIN_RATE", 5), 0, 1'b0);
    expect_write(depth5, 32'h00ff, 1'b1);
    expect_write(depth5, 32'h0100, 1'b0);
    expect_read(depth5, 32'h0100);
    apb_transfer(1'b1, depth5, 32'h0000_0000, 4'b0010);
    check(seen_error, "strobed zero maximum depth");
    apb_transfer(1'b1, depth5, 32'hffff_ff07, 4'b0001);
    check(!seen_error, "strobed minimum depth");
    expect_read(depth5, 32'h0107);

    // Read-only registers refuse writes and keep their value
    expect_write(ahn_reg_offset("AHN_RETRY_COUNT", 1), 32'h1234, 1'b1);
    expect_read(ahn_reg_offset("AHN_RETRY_COUNT", 1), 0);
    expect_write(ahn_reg_constant("AHN_ERR_STATUS"), 32'hffff, 1'b1);
    expect_write(ahn_reg_constant("AHN_ERR_LOG_INFO"), 32'hffff_ffff, 1'b1);
    expect_write(ahn_reg_constant("AHN_SF_STATUS"), 32'h3, 1'b1);
    expect_write(ahn_reg_offset("AHN_SF_POISON", 2), 32'h3, 1'b1);

    // Write-only registers read as zero
    expect_read(ahn_reg_constant("AHN_ERR_CLEAR"), 0);
    expect_read(ahn_reg_constant("AHN_COUNT_CLEAR"), 0);
    expect_read(ahn_reg_constant("AHN_SF_REINIT"), 0);
    expect_read(ahn_reg_constant("AHN_SF_POISON_CLEAR"), 0);

    // The byte offset of PADDR is ignored
    expect_read(max0 | 12'h3, 84);
  endtask

  task automatic case_unmapped();
    case_name = "unmapped";
    foreach (unmapped_offsets[index]) begin
      apb_read(unmapped_offsets[index]);
      check(seen_error, $sformatf("read of unmapped offset %h", unmapped_offsets[index]));
      apb_write(unmapped_offsets[index], $urandom());
      check(seen_error, $sformatf("write of unmapped offset %h", unmapped_offsets[index]));
    end
  endtask

  task automatic case_counters();
    logic [APB_ADDR_W-1:0] retry2 = ahn_reg_offset("AHN_RETRY_COUNT", 2);
    case_name = "counters";
    reset_for(2);
    for (int index = 0; index < 3000; index++) begin
      next_ingress.retry = 1'($urandom());
      next_ingress.retry_class = class_t'($urandom());
      next_ingress.grant = 1'($urandom());
      next_ingress.grant_class = class_t'($urandom());
      next_corrected = $urandom_range(3) == 0;
      next_uncorrectable = $urandom_range(7) == 0;
      tick();
    end
    for (int c = 0; c < NUM_CLASS; c++) begin
      apb_read(ahn_reg_offset("AHN_RETRY_COUNT", c));
      check(seen_rdata > 0, "retry counter moved");
      apb_read(ahn_reg_offset("AHN_GRANT_COUNT", c));
    end
    apb_read(ahn_reg_constant("AHN_SF_CORRECTED_COUNT"));
    apb_read(ahn_reg_constant("AHN_SF_UNCORRECTABLE_COUNT"));

    // Clear with an event in the access phase
    next_psel = 1'b1;
    next_penable = 1'b0;
    next_pwrite = 1'b1;
    next_paddr = ahn_reg_constant("AHN_COUNT_CLEAR");
    next_pwdata = COUNT_CLEAR_INGRESS;
    next_pstrb = 4'b1111;
    tick();
    next_penable = 1'b1;
    next_ingress.retry = 1'b1;
    next_ingress.retry_class = 2'd2;
    next_corrected = 1'b1;
    tick();
    next_psel = 1'b0;
    next_penable = 1'b0;
    expect_read(retry2, 1);
    expect_read(ahn_reg_offset("AHN_GRANT_COUNT", 3), 0);
    apb_read(ahn_reg_constant("AHN_SF_CORRECTED_COUNT"));
    check(seen_rdata > 1, "filter count kept by an ingress clear");
    expect_write(ahn_reg_constant("AHN_COUNT_CLEAR"), COUNT_CLEAR_SF, 1'b0);
    expect_read(ahn_reg_constant("AHN_SF_CORRECTED_COUNT"), 0);
    expect_read(retry2, 1);
  endtask

  task automatic case_flow_counters();
    logic [APB_ADDR_W-1:0] count_clear = ahn_reg_constant("AHN_COUNT_CLEAR");
    case_name = "flow_counters";
    reset_for(2);
    for (int n = 0; n < FLOW_COUNTERS; n++) begin
      expect_read(FLOW_COUNT_OFFSET[n], 0);
    end

    for (int index = 0; index < 2000; index++) begin
      next_flow = random_flow();
      tick();
    end
    for (int n = 0; n < FLOW_COUNTERS; n++) begin
      apb_read(FLOW_COUNT_OFFSET[n]);
      check(seen_rdata > 0, $sformatf("flow counter %0d moved", n));
      expect_write(FLOW_COUNT_OFFSET[n], 0, 1'b1);
      expect_write(FLOW_COUNT_OFFSET[n], 32'hffff_ffff, 1'b1);
      expect_read(FLOW_COUNT_OFFSET[n], flow_count[n]);
    end

    // Other groups and a strobed-off FLOW bit leave the counts
    expect_write(count_clear, COUNT_CLEAR_INGRESS | COUNT_CLEAR_SF, 1'b0);
    apb_transfer(1'b1, count_clear, COUNT_CLEAR_FLOW, 4'b1110);
    check(!seen_error, "strobed count clear");
    apb_read(FLOW_COUNT_OFFSET[2]);
    check(seen_rdata > 0, "flow counter kept by other clears");

    // Clear with every event in the access phase
    next_psel = 1'b1;
    next_penable = 1'b0;
    next_pwrite = 1'b1;
    next_paddr = count_clear;
    next_pwdata = COUNT_CLEAR_FLOW;
    next_pstrb = 4'b1111;
    tick();
    next_penable = 1'b1;
    next_flow = '1;
    next_flow.excl_fail = 1'b0;
    tick();
    next_psel = 1'b0;
    next_penable = 1'b0;
    expect_read(FLOW_COUNT_OFFSET[0], 1);
    expect_read(FLOW_COUNT_OFFSET[1], 0);
    expect_read(FLOW_COUNT_OFFSET[4], 1);

    // Wrap past the top
    flow_count[3] = 32'hffff_fffe;
    dut.flow_count_r[3] = 32'hffff_fffe;
    next_flow.stash_pulled = 1'b1;
    tick();
    next_flow.stash_pulled = 1'b1;
    tick();
    expect_read(FLOW_COUNT_OFFSET[3], 0);
  endtask

  task automatic case_error_log();
    logic [APB_ADDR_W-1:0] info = ahn_reg_constant("AHN_ERR_LOG_INFO");
    logic [APB_ADDR_W-1:0] status = ahn_reg_constant("AHN_ERR_STATUS");
    logic [APB_ADDR_W-1:0] clear = ahn_reg_constant("AHN_ERR_CLEAR");
    logic [APB_ADDR_W-1:0] enable = ahn_reg_constant("AHN_ERR_ENABLE");
    err_event_t first;
    case_name = "error_log";
    reset_for(2);

    // First error
    first = random_error();
    first.code = ERR_MEM_READ;
    next_err[ERR_SRC_MEMPORT] = first;
    tick();
    check(irq, "interrupt one cycle after the first error");
    expect_read(info,
                LOG_VALID | (ERR_MEM_READ << LOG_CODE_SHIFT) | (ERR_SRC_MEMPORT << LOG_UNIT_SHIFT)
                          | (int'(first.src_id) << LOG_SRC_ID_SHIFT));
    expect_read(ahn_reg_constant("AHN_ERR_LOG_ADDR_LO"), first.addr[31:0]);
    expect_read(ahn_reg_constant("AHN_ERR_LOG_ADDR_HI"), first.addr[PA_W-1:32]);
    expect_read(ahn_reg_constant("AHN_ERR_LOG_TXN"), first.txn_id);
    expect_read(status, 1 << ERR_MEM_READ);

    // A later error only sets overflow
    next_err[ERR_SRC_INGRESS] = random_error();
    next_err[ERR_SRC_INGRESS].code = ERR_BAD_SIZE;
    tick();
    expect_read(info,
                LOG_VALID | LOG_OVERFLOW | (ERR_MEM_READ << LOG_CODE_SHIFT)
                          | (ERR_SRC_MEMPORT << LOG_UNIT_SHIFT) | (int'(first.src_id) << LOG_SRC_ID_SHIFT));
    expect_read(status, (1 << ERR_MEM_READ) | (1 << ERR_BAD_SIZE));

    // Log clear keeps the fields
    expect_write(clear, ERR_CLEAR_LOG, 1'b0);
    expect_read(info,
                (ERR_MEM_READ << LOG_CODE_SHIFT) | (ERR_SRC_MEMPORT << LOG_UNIT_SHIFT)
                          | (int'(first.src_id) << LOG_SRC_ID_SHIFT));
    check(irq, "log clear leaves status and interrupt");

    // Three units in one cycle on an empty log
    next_err[ERR_SRC_DATABUF] = random_error();
    next_err[ERR_SRC_TRACKER] = random_error();
    next_err[ERR_SRC_TRACKER].code = ERR_UNEXPECTED_RSP;
    next_err[ERR_SRC_SF] = random_error();
    first = next_err[ERR_SRC_TRACKER];
    tick();
    expect_read(info,
                LOG_VALID | LOG_OVERFLOW | (ERR_UNEXPECTED_RSP << LOG_CODE_SHIFT)
                          | (ERR_SRC_TRACKER << LOG_UNIT_SHIFT) | (int'(first.src_id) << LOG_SRC_ID_SHIFT));
    expect_read(ahn_reg_constant("AHN_ERR_LOG_TXN"), first.txn_id);

    // Clear everything, with an error in the access phase of the clear
    next_psel = 1'b1;
    next_penable = 1'b0;
    next_pwrite = 1'b1;
    next_paddr = clear;
    next_pwdata = ERR_CLEAR_LOG | ERR_CODE_MASK;
    next_pstrb = 4'b1111;
    tick();
    next_penable = 1'b1;
    next_err[ERR_SRC_SNOOP] = random_error();
    next_err[ERR_SRC_SNOOP].code = ERR_SNOOP;
    first = next_err[ERR_SRC_SNOOP];
    tick();
    next_psel = 1'b0;
    next_penable = 1'b0;
    expect_read(info,
                LOG_VALID | (ERR_SNOOP << LOG_CODE_SHIFT) | (ERR_SRC_SNOOP << LOG_UNIT_SHIFT)
                          | (int'(first.src_id) << LOG_SRC_ID_SHIFT));
    expect_read(status, 1 << ERR_SNOOP);

    // Enable masks only the interrupt
    check(irq, "interrupt for an enabled status bit");
    expect_write(enable, ERR_CODE_MASK & ~(1 << ERR_SNOOP), 1'b0);
    check(!irq, "interrupt with its enable cleared");
    next_err[ERR_SRC_SF] = random_error();
    next_err[ERR_SRC_SF].code = ERR_SF_POISON_FULL;
    tick();
    check(irq, "interrupt from another enabled code");
    expect_write(clear, 1 << ERR_SF_POISON_FULL, 1'b0);
    check(!irq, "interrupt after clearing the enabled code");
    expect_read(status, 1 << ERR_SNOOP);
    expect_write(enable, 32'hffff_ffff, 1'b0);
    expect_read(enable, ERR_CODE_MASK);
    check(irq, "interrupt after enabling the set code");
    expect_write(clear, 32'hffff_ffff, 1'b0);
    check(!irq, "interrupt after clearing every status bit");
    expect_read(status, 0);
    expect_read(info,
                0 | (ERR_SNOOP << LOG_CODE_SHIFT) | (ERR_SRC_SNOOP << LOG_UNIT_SHIFT)
                          | (int'(first.src_id) << LOG_SRC_ID_SHIFT));
  endtask

  task automatic case_filter();
    case_name = "filter";
    reset_for(2);
    for (int round = 0; round < 8; round++) begin
      sf_stat.init_done = 1'($urandom());
      sf_stat.poison_overflow = 1'($urandom());
      for (int i = 0; i < SF_POISON_ENTRIES; i++) begin
        sf_stat.poison[i].valid = 1'($urandom());
        sf_stat.poison[i].set   = sf_set_t'($urandom());
        sf_stat.poison[i].way   = sf_way_t'($urandom());
        apb_read(ahn_reg_offset("AHN_SF_POISON", i));
      end
      apb_read(ahn_reg_constant("AHN_SF_STATUS"));
    end
    expect_write(ahn_reg_constant("AHN_SF_REINIT"), SF_REINIT_START, 1'b0);
    expect_write(ahn_reg_constant("AHN_SF_REINIT"), 0, 1'b0);
    expect_write(ahn_reg_constant("AHN_SF_POISON_CLEAR"), 2, 1'b0);
    expect_write(ahn_reg_constant("AHN_SF_POISON_CLEAR"), 3, 1'b0);
    apb_transfer(1'b1, ahn_reg_constant("AHN_SF_POISON_CLEAR"), 1, 4'b1110);
    check(!seen_error, "poison clear without strobe");
    apb_transfer(1'b1, ahn_reg_constant("AHN_SF_REINIT"), SF_REINIT_START, 4'b1110);
    idle(2);
  endtask

  // Monitor registers return the unit's snapshot, and the control register
  // pulses its commands in the cycle after the access phase.
  task automatic randomize_monitors();
    for (int p = 0; p < NUM_PART; p++) begin
      mon_trackers[p] = ID_W'($urandom());
      mon_trackers_peak[p] = ID_W'($urandom());
      mon_reads[p] = $urandom();
      mon_writes[p] = $urandom();
    end
  endtask

  task automatic case_monitors();
    case_name = "monitors";
    reset_for(2);
    for (int round = 0; round < 4; round++) begin
      randomize_monitors();
      for (int p = 0; p < NUM_PART; p++) begin
        apb_read(ahn_reg_offset("AHN_MON_TRACKERS", p));
        apb_read(ahn_reg_offset("AHN_MON_READS", p));
        apb_read(ahn_reg_offset("AHN_MON_WRITES", p));
      end
      expect_write(ahn_reg_offset("AHN_MON_READS", round), 0, 1'b1);
      expect_write(ahn_reg_offset("AHN_MON_TRACKERS", round), 0, 1'b1);
    end
    expect_write(MON_CONTROL, MON_CONTROL_SNAPSHOT, 1'b0);
    expect_write(MON_CONTROL, MON_CONTROL_CLEAR, 1'b0);
    expect_write(MON_CONTROL, MON_CONTROL_SNAPSHOT | MON_CONTROL_CLEAR, 1'b0);
    expect_write(MON_CONTROL, 0, 1'b0);
    apb_transfer(1'b1, MON_CONTROL, MON_CONTROL_SNAPSHOT, 4'b1110);
    check(!seen_error, "monitor control without strobe");
    apb_read(MON_CONTROL);
    check(!seen_error && seen_rdata == 0, "monitor control reads as zero");
    idle(2);
  endtask

  // Random accesses and events, with resets in mid-traffic
  task automatic case_random();
    case_name = "random";
    for (int index = 0; index < RANDOM_TRANSFERS; index++) begin
      logic [APB_ADDR_W-1:0] offset;
      logic [31:0] data;
      logic [3:0] strb;
      if (index == RANDOM_TRANSFERS / 3 || index == (2 * RANDOM_TRANSFERS) / 3) begin
        reset_for(1 + $urandom_range(3));
      end
      if ($urandom_range(9) == 0) begin
        offset = APB_ADDR_W'($urandom());
      end else begin
        offset = mapped_offsets[$urandom_range(mapped_offsets.size()-1)];
      end
      data = $urandom();
      if ($urandom_range(1) == 0) begin
        data = data & 32'h0000_00ff;
      end
      if ($urandom_range(3) == 0) begin
        data = data & 32'h0000_001f;
      end
      strb = ($urandom_range(3) == 0) ? 4'($urandom()) : 4'b1111;
      if ($urandom_range(5) == 0) begin
        next_err[$urandom_range(NUM_ERR_SRC-1)] = random_error();
        if ($urandom_range(3) == 0) begin
          next_err[$urandom_range(NUM_ERR_SRC-1)] = random_error();
        end
      end
      next_ingress.retry = 1'($urandom());
      next_ingress.retry_class = class_t'($urandom());
      next_corrected = $urandom_range(7) == 0;
      if ($urandom_range(3) == 0) begin
        next_flow = random_flow();
      end
      if ($urandom_range(15) == 0) begin
        randomize_monitors();
      end
      apb_transfer($urandom_range(2) != 0, offset, data, strb);
      if ($urandom_range(3) == 0) begin
        next_ingress.grant = 1'b1;
        next_ingress.grant_class = class_t'($urandom());
        next_uncorrectable = 1'($urandom());
        tick();
      end
    end
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    cycle = 0;
    checks = 0;
    case_name = "map";
    pending_clear_ingress = 1'b0;
    pending_clear_sf = 1'b0;
    pending_clear_flow = 1'b0;
    pending_status_clear = 0;
    pending_log_clear = 1'b0;
    sf_stat = '0;
    randomize_monitors();
    clear_events();
    load_map();
    model_reset();

    case_name = "reset";
    reset_for(4);
    case_reset_values();
    case_first_access();
    case_refusals();
    case_unmapped();
    case_counters();
    case_flow_counters();
    case_error_log();
    case_filter();
    case_monitors();
    case_random();

    $display("tb_regs: %0d cycles", cycle);
    $display("tb_regs: %0d passed, 0 failed", checks);
    $finish;
  end

endmodule

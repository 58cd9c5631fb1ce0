// APB4 register file, error log and error interrupt
//
// Every transfer completes with no wait state. Read data, the refusal checks and
// the error response are decided in the setup phase and held in flops for the
// access phase, and a write that is accepted takes effect at the end of that
// phase. Error events from the units set status bits and fill a one-entry log
// that keeps the first error until software clears it.
module ahn_regs
  import ahn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [          31:0] i_apb_pwdata,
    input  logic [           3:0] i_apb_pstrb,
    input  logic [           2:0] i_apb_pprot,
    output logic                  o_apb_pready,
    output logic [          31:0] o_apb_prdata,
    output logic                  o_apb_pslverr,

    output cfg_t          o_cfg,
    input  err_event_t    i_err         [NUM_ERR_SRC],
    input  ingress_stat_t i_ingress_stat,
    input  sf_stat_t      i_sf_stat,
    input  flow_stat_t    i_flow_stat,
    output sf_ctrl_t      o_sf_ctrl,

    // Partition monitors
    input  logic [NUM_PART-1:0][ID_W-1:0] i_mon_trackers,
    input  logic [NUM_PART-1:0][ID_W-1:0] i_mon_trackers_peak,
    input  logic [NUM_PART-1:0][    31:0] i_mon_reads,
    input  logic [NUM_PART-1:0][    31:0] i_mon_writes,
    output logic                          o_mon_snapshot,
    output logic                          o_mon_clear,

    output logic o_irq
);

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] QUOTA_MIN_BASE = 12'h000;
  localparam logic [APB_ADDR_W-1:0] QUOTA_MAX_BASE = 12'h040;
  localparam logic [APB_ADDR_W-1:0] CLASS_WEIGHT_ADDR = 12'h080;
  localparam logic [APB_ADDR_W-1:0] CLASS_AGE_LIMIT_ADDR = 12'h084;
  localparam logic [APB_ADDR_W-1:0] MEM_SLOTS_ADDR = 12'h088;
  localparam logic [APB_ADDR_W-1:0] BUCKET_MIN_RATE_BASE = 12'h100;
  localparam logic [APB_ADDR_W-1:0] BUCKET_MAX_RATE_BASE = 12'h140;
  localparam logic [APB_ADDR_W-1:0] BUCKET_DEPTH_BASE = 12'h180;
  localparam logic [APB_ADDR_W-1:0] RETRY_COUNT_BASE = 12'h200;
  localparam logic [APB_ADDR_W-1:0] GRANT_COUNT_BASE = 12'h210;
  localparam logic [APB_ADDR_W-1:0] SF_CORRECTED_COUNT_ADDR = 12'h220;
  localparam logic [APB_ADDR_W-1:0] SF_UNCORRECTABLE_COUNT_ADDR = 12'h224;
  localparam logic [APB_ADDR_W-1:0] COUNT_CLEAR_ADDR = 12'h228;
  localparam logic [APB_ADDR_W-1:0] FLOW_COUNT_BASE = 12'h240;
  localparam logic [APB_ADDR_W-1:0] SF_STATUS_ADDR = 12'h300;
  localparam logic [APB_ADDR_W-1:0] SF_REINIT_ADDR = 12'h304;
  localparam logic [APB_ADDR_W-1:0] SF_POISON_CLEAR_ADDR = 12'h308;
  localparam logic [APB_ADDR_W-1:0] SF_POISON_BASE = 12'h310;
  localparam logic [APB_ADDR_W-1:0] ERR_STATUS_ADDR = 12'h400;
  localparam logic [APB_ADDR_W-1:0] ERR_ENABLE_ADDR = 12'h404;
  localparam logic [APB_ADDR_W-1:0] ERR_CLEAR_ADDR = 12'h408;
  localparam logic [APB_ADDR_W-1:0] ERR_LOG_INFO_ADDR = 12'h40c;
  localparam logic [APB_ADDR_W-1:0] ERR_LOG_ADDR_LO_ADDR = 12'h410;
  localparam logic [APB_ADDR_W-1:0] ERR_LOG_ADDR_HI_ADDR = 12'h414;
  localparam logic [APB_ADDR_W-1:0] ERR_LOG_TXN_ADDR = 12'h418;
  localparam logic [APB_ADDR_W-1:0] MON_TRACKERS_BASE = 12'h800;
  localparam logic [APB_ADDR_W-1:0] MON_READS_BASE = 12'h840;
  localparam logic [APB_ADDR_W-1:0] MON_WRITES_BASE = 12'h880;
  localparam logic [APB_ADDR_W-1:0] MON_CONTROL_ADDR = 12'h8c0;

  // Reset values
  localparam logic [ID_W-1:0] QUOTA_MAX_RESET = ID_W'(MIN_QUOTA_SUM_MAX);
  localparam logic [3:0] CLASS_WEIGHT_RESET = 4'd1;
  localparam logic [7:0] CLASS_AGE_LIMIT_RESET = 8'd16;
  localparam logic [MEM_SLOTS_W-1:0] MEM_SLOTS_RESET = MEM_SLOTS_W'(NUM_ID);
  localparam logic [15:0] BUCKET_MIN_RATE_RESET = 16'h0000;
  localparam logic [15:0] BUCKET_MAX_RATE_RESET = 16'hffff;
  localparam logic [7:0] BUCKET_DEPTH_RESET = 8'hff;
  localparam int unsigned NUM_ERR_CODE = 16;
  localparam logic [NUM_ERR_CODE-1:0] ERR_ENABLE_RESET = 16'hfffe;

  // Field positions
  localparam int unsigned LOG_UNIT_W = $clog2(NUM_ERR_SRC);
  localparam int unsigned LOG_VALID_BIT = 31;
  localparam int unsigned LOG_OVERFLOW_BIT = 30;
  localparam int unsigned LOG_CLEAR_BIT = 31;
  localparam int unsigned MIN_SUM_W = ID_W + $clog2(NUM_PART) + 1;
  localparam int unsigned FLOW_COUNTERS = 5;
  localparam int unsigned FLOW_INDEX_W = $clog2(FLOW_COUNTERS);

  function automatic logic in_block(input logic [APB_ADDR_W-1:0] offset,
                                    input logic [APB_ADDR_W-1:0] base, input int unsigned count);
    return (offset >= base) && (offset < base + APB_ADDR_W'(4 * count));
  endfunction

  // Configuration
  logic [NUM_PART-1:0][ID_W-1:0] quota_min_r;
  logic [NUM_PART-1:0][ID_W-1:0] quota_max_r;
  logic [NUM_CLASS-1:0][3:0] class_weight_r;
  logic [7:0] class_age_limit_r;
  logic [MEM_SLOTS_W-1:0] mem_slots_r;
  logic [NUM_PART-1:0][15:0] bucket_min_rate_r;
  logic [NUM_PART-1:0][15:0] bucket_max_rate_r;
  logic [NUM_PART-1:0][7:0] bucket_min_depth_r;
  logic [NUM_PART-1:0][7:0] bucket_max_depth_r;

  // Counters
  logic [NUM_CLASS-1:0][31:0] retry_count_r;
  logic [NUM_CLASS-1:0][31:0] grant_count_r;
  logic [31:0] sf_corrected_count_r;
  logic [31:0] sf_uncorrectable_count_r;
  logic [FLOW_COUNTERS-1:0][31:0] flow_count_r;

  // Errors
  logic [NUM_ERR_CODE-1:0] err_status_r;
  logic [NUM_ERR_CODE-1:0] err_enable_r;
  logic log_valid_r;
  logic log_overflow_r;
  err_code_e log_code_r;
  logic [LOG_UNIT_W-1:0] log_unit_r;
  node_t log_src_id_r;
  pa_t log_addr_r;
  txn_t log_txn_id_r;

  sf_ctrl_t sf_ctrl_r;

  // Decode
  logic [APB_ADDR_W-1:0] address;
  logic [PART_W-1:0] part;
  logic [CLASS_W-1:0] class_index;
  logic [1:0] poison_index;
  logic [FLOW_INDEX_W-1:0] flow_index;
  logic hit_quota_min;
  logic hit_quota_max;
  logic hit_class_weight;
  logic hit_class_age_limit;
  logic hit_mem_slots;
  logic hit_bucket_min_rate;
  logic hit_bucket_max_rate;
  logic hit_bucket_depth;
  logic hit_count_clear;
  logic hit_sf_reinit;
  logic hit_sf_poison_clear;
  logic hit_err_enable;
  logic hit_err_clear;
  logic hit_mon_control;
  logic mapped;
  logic read_only;
  logic [31:0] read_data;

  // Write path
  logic apb_setup;
  logic apb_access;
  logic [31:0] byte_mask;
  logic [31:0] merged;
  logic [MIN_SUM_W-1:0] min_sum_r;
  logic [MIN_SUM_W-1:0] min_sum_after;
  logic refused;
  logic write_commit;

  // Response decided in the setup phase
  logic [31:0] response_data_r;
  logic response_error_r;
  logic write_accept_r;
  logic [31:0] write_value_r;

  // Events
  logic [NUM_ERR_CODE-1:0] err_events;
  logic [NUM_ERR_CODE-1:0] err_clear;
  logic log_clear;
  logic log_empty;
  logic err_any;
  logic err_several;
  logic [LOG_UNIT_W-1:0] err_first;
  logic count_clear_ingress;
  logic count_clear_sf;
  logic count_clear_flow;
  logic [FLOW_COUNTERS-1:0] flow_events;

  assign address = {i_apb_paddr[APB_ADDR_W-1:2], 2'b00};
  assign part = address[2+:PART_W];
  assign class_index = address[2+:CLASS_W];
  assign poison_index = address[3:2];
  assign flow_index = address[2+:FLOW_INDEX_W];

  assign hit_quota_min = in_block(address, QUOTA_MIN_BASE, NUM_PART);
  assign hit_quota_max = in_block(address, QUOTA_MAX_BASE, NUM_PART);
  assign hit_class_weight = address == CLASS_WEIGHT_ADDR;
  assign hit_class_age_limit = address == CLASS_AGE_LIMIT_ADDR;
  assign hit_mem_slots = address == MEM_SLOTS_ADDR;
  assign hit_bucket_min_rate = in_block(address, BUCKET_MIN_RATE_BASE, NUM_PART);
  assign hit_bucket_max_rate = in_block(address, BUCKET_MAX_RATE_BASE, NUM_PART);
  assign hit_bucket_depth = in_block(address, BUCKET_DEPTH_BASE, NUM_PART);
  assign hit_count_clear = address == COUNT_CLEAR_ADDR;
  assign hit_sf_reinit = address == SF_REINIT_ADDR;
  assign hit_sf_poison_clear = address == SF_POISON_CLEAR_ADDR;
  assign hit_err_enable = address == ERR_ENABLE_ADDR;
  assign hit_err_clear = address == ERR_CLEAR_ADDR;
  assign hit_mon_control = address == MON_CONTROL_ADDR;

  // Read mux
  // Write-only registers read as zero, and their entry here only marks them mapped.
  always_comb begin
    read_data = '0;
    mapped = 1'b1;
    read_only = 1'b0;
    if (hit_quota_min) begin
      read_data[ID_W-1:0] = quota_min_r[part];
    end else if (hit_quota_max) begin
      read_data[ID_W-1:0] = quota_max_r[part];
    end else if (hit_class_weight) begin
      read_data[4*NUM_CLASS-1:0] = class_weight_r;
    end else if (hit_class_age_limit) begin
      read_data[7:0] = class_age_limit_r;
    end else if (hit_mem_slots) begin
      read_data[MEM_SLOTS_W-1:0] = mem_slots_r;
    end else if (hit_bucket_min_rate) begin
      read_data[15:0] = bucket_min_rate_r[part];
    end else if (hit_bucket_max_rate) begin
      read_data[15:0] = bucket_max_rate_r[part];
    end else if (hit_bucket_depth) begin
      read_data[15:0] = {bucket_max_depth_r[part], bucket_min_depth_r[part]};
    end else if (in_block(address, RETRY_COUNT_BASE, NUM_CLASS)) begin
      read_data = retry_count_r[class_index];
      read_only = 1'b1;
    end else if (in_block(address, GRANT_COUNT_BASE, NUM_CLASS)) begin
      read_data = grant_count_r[class_index];
      read_only = 1'b1;
    end else if (address == SF_CORRECTED_COUNT_ADDR) begin
      read_data = sf_corrected_count_r;
      read_only = 1'b1;
    end else if (address == SF_UNCORRECTABLE_COUNT_ADDR) begin
      read_data = sf_uncorrectable_count_r;
      read_only = 1'b1;
    end else if (in_block(address, FLOW_COUNT_BASE, FLOW_COUNTERS)) begin
      read_data = flow_count_r[flow_index];
      read_only = 1'b1;
    end else if (hit_count_clear || hit_sf_reinit || hit_sf_poison_clear || hit_err_clear ||
                 hit_mon_control) begin
      read_data = '0;
    end else if (address == SF_STATUS_ADDR) begin
      read_data[1:0] = {i_sf_stat.poison_overflow, i_sf_stat.init_done};
      read_only = 1'b1;
    end else if (in_block(address, SF_POISON_BASE, SF_POISON_ENTRIES)) begin
      read_data[31] = i_sf_stat.poison[poison_index].valid;
      read_data[16+:SF_WAY_W] = i_sf_stat.poison[poison_index].way;
      read_data[SF_SET_W-1:0] = i_sf_stat.poison[poison_index].set;
      read_only = 1'b1;
    end else if (address == ERR_STATUS_ADDR) begin
      read_data[NUM_ERR_CODE-1:0] = err_status_r;
      read_only = 1'b1;
    end else if (hit_err_enable) begin
      read_data[NUM_ERR_CODE-1:0] = err_enable_r;
    end else if (address == ERR_LOG_INFO_ADDR) begin
      read_data[LOG_VALID_BIT] = log_valid_r;
      read_data[LOG_OVERFLOW_BIT] = log_overflow_r;
      read_data[8+:NODE_W] = log_src_id_r;
      read_data[4+:LOG_UNIT_W] = log_unit_r;
      read_data[3:0] = log_code_r;
      read_only = 1'b1;
    end else if (address == ERR_LOG_ADDR_LO_ADDR) begin
      read_data = log_addr_r[31:0];
      read_only = 1'b1;
    end else if (address == ERR_LOG_ADDR_HI_ADDR) begin
      read_data[PA_W-33:0] = log_addr_r[PA_W-1:32];
      read_only = 1'b1;
    end else if (address == ERR_LOG_TXN_ADDR) begin
      read_data[TXN_W-1:0] = log_txn_id_r;
      read_only = 1'b1;
    end else if (in_block(address, MON_TRACKERS_BASE, NUM_PART)) begin
      read_data[16+:ID_W] = i_mon_trackers_peak[part];
      read_data[ID_W-1:0] = i_mon_trackers[part];
      read_only = 1'b1;
    end else if (in_block(address, MON_READS_BASE, NUM_PART)) begin
      read_data = i_mon_reads[part];
      read_only = 1'b1;
    end else if (in_block(address, MON_WRITES_BASE, NUM_PART)) begin
      read_data = i_mon_writes[part];
      read_only = 1'b1;
    end else begin
      mapped = 1'b0;
    end
  end

  // Write data under the byte strobes
  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      byte_mask[8*lane+:8] = {8{i_apb_pstrb[lane]}};
    end
  end

  assign merged = (read_data & ~byte_mask) | (i_apb_pwdata & byte_mask);

  // Refusal checks
  always_comb begin
    min_sum_after = min_sum_r - MIN_SUM_W'(quota_min_r[part]) + MIN_SUM_W'(merged[ID_W-1:0]);

    refused = 1'b0;
    if (hit_quota_min) begin
      refused = (min_sum_after > MIN_SUM_W'(MIN_QUOTA_SUM_MAX))
          || (merged[ID_W-1:0] > quota_max_r[part]);
    end else if (hit_quota_max) begin
      refused = (merged[ID_W-1:0] == '0) || (merged[ID_W-1:0] < quota_min_r[part]);
    end else if (hit_mem_slots) begin
      refused = merged[MEM_SLOTS_W-1:0] == '0;
    end else if (hit_bucket_max_rate) begin
      refused = merged[15:0] == '0;
    end else if (hit_bucket_depth) begin
      refused = merged[15:8] == '0;
    end
  end

  // APB response
  // PADDR, PWRITE, PWDATA and PSTRB are stable from the setup phase on, so the
  // whole decision is taken there and the access phase only drives flops.
  assign apb_setup = i_apb_psel && !i_apb_penable;
  assign apb_access = i_apb_psel && i_apb_penable && i_rst_n;
  assign write_commit = apb_access && write_accept_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      response_data_r <= '0;
      response_error_r <= 1'b0;
      write_accept_r <= 1'b0;
      write_value_r <= '0;
    end else if (apb_setup) begin
      response_data_r <= read_data;
      response_error_r <= !mapped || (i_apb_pwrite && (read_only || refused));
      write_accept_r <= i_apb_pwrite && mapped && !read_only && !refused;
      write_value_r <= merged;
    end
  end

  // PREADY is the reset input itself, because a flop with a synchronous reset
  // would still be high in the first cycle of a reset.
  assign o_apb_pready  = i_rst_n;
  assign o_apb_prdata  = (apb_access && !i_apb_pwrite) ? response_data_r : '0;
  assign o_apb_pslverr = apb_access && response_error_r;

  // Configuration registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < NUM_PART; p++) begin
        quota_min_r[p] <= '0;
        quota_max_r[p] <= QUOTA_MAX_RESET;
        bucket_min_rate_r[p] <= BUCKET_MIN_RATE_RESET;
        bucket_max_rate_r[p] <= BUCKET_MAX_RATE_RESET;
        bucket_min_depth_r[p] <= BUCKET_DEPTH_RESET;
        bucket_max_depth_r[p] <= BUCKET_DEPTH_RESET;
      end
      for (int c = 0; c < NUM_CLASS; c++) begin
        class_weight_r[c] <= CLASS_WEIGHT_RESET;
      end
      class_age_limit_r <= CLASS_AGE_LIMIT_RESET;
      mem_slots_r <= MEM_SLOTS_RESET;
      err_enable_r <= ERR_ENABLE_RESET;
      min_sum_r <= '0;
    end else if (write_commit) begin
      if (hit_quota_min) begin
        quota_min_r[part] <= write_value_r[ID_W-1:0];
        min_sum_r <= min_sum_r - MIN_SUM_W'(quota_min_r[part]) + MIN_SUM_W'(write_value_r[ID_W-1:0]);
      end
      if (hit_quota_max) begin
        quota_max_r[part] <= write_value_r[ID_W-1:0];
      end
      if (hit_class_weight) begin
        class_weight_r <= write_value_r[4*NUM_CLASS-1:0];
      end
      if (hit_class_age_limit) begin
        class_age_limit_r <= write_value_r[7:0];
      end
      if (hit_mem_slots) begin
        mem_slots_r <= write_value_r[MEM_SLOTS_W-1:0];
      end
      if (hit_bucket_min_rate) begin
        bucket_min_rate_r[part] <= write_value_r[15:0];
      end
      if (hit_bucket_max_rate) begin
        bucket_max_rate_r[part] <= write_value_r[15:0];
      end
      if (hit_bucket_depth) begin
        bucket_min_depth_r[part] <= write_value_r[7:0];
        bucket_max_depth_r[part] <= write_value_r[15:8];
      end
      if (hit_err_enable) begin
        err_enable_r <= write_value_r[NUM_ERR_CODE-1:0] & ~NUM_ERR_CODE'(1);
      end
    end
  end

  always_comb begin
    o_cfg.quota_min = quota_min_r;
    o_cfg.quota_max = quota_max_r;
    o_cfg.class_weight = class_weight_r;
    o_cfg.class_age_limit = class_age_limit_r;
    o_cfg.mem_slots = mem_slots_r;
    o_cfg.bucket_min_rate = bucket_min_rate_r;
    o_cfg.bucket_max_rate = bucket_max_rate_r;
    o_cfg.bucket_min_depth = bucket_min_depth_r;
    o_cfg.bucket_max_depth = bucket_max_depth_r;
  end

  // Event counters
  // A clear and an event in the same cycle leave the counter at one.
  assign count_clear_ingress = write_commit && hit_count_clear && write_value_r[0];
  assign count_clear_sf = write_commit && hit_count_clear && write_value_r[1];
  assign count_clear_flow = write_commit && hit_count_clear && write_value_r[2];

  // Flow counters in register order
  assign flow_events = {
    i_flow_stat.stash_declined,
    i_flow_stat.stash_pulled,
    i_flow_stat.atomic_done,
    i_flow_stat.excl_fail,
    i_flow_stat.excl_pass
  };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retry_count_r <= '0;
      grant_count_r <= '0;
      sf_corrected_count_r <= '0;
      sf_uncorrectable_count_r <= '0;
      flow_count_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASS; c++) begin
        retry_count_r[c] <= (count_clear_ingress ? '0 : retry_count_r[c])
            + 32'(i_ingress_stat.retry && (i_ingress_stat.retry_class == CLASS_W'(c)));
        grant_count_r[c] <= (count_clear_ingress ? '0 : grant_count_r[c])
            + 32'(i_ingress_stat.grant && (i_ingress_stat.grant_class == CLASS_W'(c)));
      end
      sf_corrected_count_r <= (count_clear_sf ? '0 : sf_corrected_count_r)
          + 32'(i_sf_stat.corrected);
      sf_uncorrectable_count_r <= (count_clear_sf ? '0 : sf_uncorrectable_count_r)
          + 32'(i_sf_stat.uncorrectable);
      for (int n = 0; n < FLOW_COUNTERS; n++) begin
        flow_count_r[n] <= (count_clear_flow ? '0 : flow_count_r[n]) + 32'(flow_events[n]);
      end
    end
  end

  // Error status and log
  // The lowest source index wins the log when several report in one cycle, and
  // an error in the cycle of a log clear is logged as the new first error.
  always_comb begin
    err_events = '0;
    err_any = 1'b0;
    err_several = 1'b0;
    err_first = '0;
    for (int s = NUM_ERR_SRC - 1; s >= 0; s--) begin
      if (i_err[s].valid) begin
        err_events[i_err[s].code] = 1'b1;
        err_several = err_several || err_any;
        err_any = 1'b1;
        err_first = LOG_UNIT_W'(s);
      end
    end
    err_events[ERR_NONE] = 1'b0;
  end

  assign err_clear = (write_commit && hit_err_clear) ? write_value_r[NUM_ERR_CODE-1:0] : '0;
  assign log_clear = write_commit && hit_err_clear && write_value_r[LOG_CLEAR_BIT];
  assign log_empty = !log_valid_r || log_clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_status_r <= '0;
      log_valid_r <= 1'b0;
      log_overflow_r <= 1'b0;
      log_code_r <= ERR_NONE;
      log_unit_r <= '0;
      log_src_id_r <= '0;
      log_addr_r <= '0;
      log_txn_id_r <= '0;
    end else begin
      err_status_r <= (err_status_r & ~err_clear) | err_events;

      if (log_clear) begin
        log_valid_r <= 1'b0;
        log_overflow_r <= 1'b0;
      end

      if (err_any && log_empty) begin
        log_valid_r <= 1'b1;
        log_overflow_r <= err_several;
        log_code_r <= i_err[err_first].code;
        log_unit_r <= err_first;
        log_src_id_r <= i_err[err_first].src_id;
        log_addr_r <= i_err[err_first].addr;
        log_txn_id_r <= i_err[err_first].txn_id;
      end else if (err_any) begin
        log_overflow_r <= 1'b1;
      end
    end
  end

  // Gated by the reset input for the same reason as PREADY
  assign o_irq = i_rst_n && ((err_status_r & err_enable_r) != '0);

  // Filter commands
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sf_ctrl_r <= '0;
    end else begin
      sf_ctrl_r.reinit <= write_commit && hit_sf_reinit && write_value_r[0];
      sf_ctrl_r.poison_clear <= write_commit && hit_sf_poison_clear && i_apb_pstrb[0];
      if (write_commit && hit_sf_poison_clear && i_apb_pstrb[0]) begin
        sf_ctrl_r.poison_clear_index <= write_value_r[1:0];
      end
    end
  end

  assign o_sf_ctrl = sf_ctrl_r;

  // Monitor commands
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_mon_snapshot <= 1'b0;
      o_mon_clear <= 1'b0;
    end else begin
      o_mon_snapshot <= write_commit && hit_mon_control && write_value_r[0];
      o_mon_clear <= write_commit && hit_mon_control && write_value_r[1];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Protection attributes are not checked, and the byte offset of a word access is ignored.
  logic unused_apb;
  assign unused_apb = ^{i_apb_pprot, i_apb_paddr[1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  logic apb_access_phase;
  logic [MIN_SUM_W-1:0] min_sum;

  assign apb_access_phase = i_apb_psel && i_apb_penable;

  always_comb begin
    min_sum = '0;
    for (int p = 0; p < NUM_PART; p++) begin
      min_sum = min_sum + MIN_SUM_W'(quota_min_r[p]);
    end
  end

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // APB completer. The requester's side is checked in ahn_port_checks, which
  // stops those checks when the requester is reset with i_rst_n, two cycles
  // before our own reset arrives.
  a_apb_zero_wait :
  assert property (apb_access_phase |-> o_apb_pready);

  a_apb_error_in_access :
  assert property (o_apb_pslverr |-> apb_access_phase);

  // Configuration rules
  a_min_sum :
  assert property ((min_sum == min_sum_r) && (min_sum_r <= MIN_SUM_W'(MIN_QUOTA_SUM_MAX)));

  a_mem_slots_nonzero :
  assert property (mem_slots_r != '0);

  for (genvar p = 0; p < NUM_PART; p++) begin : g_quota_check
    a_quota_order :
    assert property ((quota_max_r[p] != '0) && (quota_max_r[p] >= quota_min_r[p]));

    a_bucket_nonzero :
    assert property ((bucket_max_rate_r[p] != '0) && (bucket_max_depth_r[p] != '0));
  end

  // Flow events
  a_flow_excl_one_outcome :
  assert property (!(i_flow_stat.excl_pass && i_flow_stat.excl_fail));

  // Error events
  for (genvar s = 0; s < NUM_ERR_SRC; s++) begin : g_err_check
    a_err_code_known :
    assert property (i_err[s].valid |-> i_err[s].code != ERR_NONE);
  end
`endif

endmodule

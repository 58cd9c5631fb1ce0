// Register file and error log with the partition monitors it reads
module ahn_reg_side
  import ahn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4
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

    // Configuration, errors and statistics
    output cfg_t          o_cfg,
    input  err_event_t    i_err         [NUM_ERR_SRC],
    input  ingress_stat_t i_ingress_stat,
    input  sf_stat_t      i_sf_stat,
    input  flow_stat_t    i_flow_stat,
    output sf_ctrl_t      o_sf_ctrl,

    // Events the partition monitors count
    input logic     i_alloc_valid,
    input alloc_t   i_alloc,
    input logic     i_retire_valid,
    input retire_t  i_retire,
    input logic     i_issue_valid,
    input mem_req_t i_issue,

    output logic o_irq
);

  logic [NUM_PART-1:0][ID_W-1:0] mon_trackers;
  logic [NUM_PART-1:0][ID_W-1:0] mon_trackers_peak;
  logic [NUM_PART-1:0][    31:0] mon_reads;
  logic [NUM_PART-1:0][    31:0] mon_writes;
  logic                          mon_snapshot;
  logic                          mon_clear;

  // Registers and error log
  ahn_regs u_regs (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_apb_psel         (i_apb_psel),
      .i_apb_penable      (i_apb_penable),
      .i_apb_pwrite       (i_apb_pwrite),
      .i_apb_paddr        (i_apb_paddr),
      .i_apb_pwdata       (i_apb_pwdata),
      .i_apb_pstrb        (i_apb_pstrb),
      .i_apb_pprot        (i_apb_pprot),
      .o_apb_pready       (o_apb_pready),
      .o_apb_prdata       (o_apb_prdata),
      .o_apb_pslverr      (o_apb_pslverr),
      .o_cfg              (o_cfg),
      .i_err              (i_err),
      .i_ingress_stat     (i_ingress_stat),
      .i_sf_stat          (i_sf_stat),
      .i_flow_stat        (i_flow_stat),
      .o_sf_ctrl          (o_sf_ctrl),
      .i_mon_trackers     (mon_trackers),
      .i_mon_trackers_peak(mon_trackers_peak),
      .i_mon_reads        (mon_reads),
      .i_mon_writes       (mon_writes),
      .o_mon_snapshot     (mon_snapshot),
      .o_mon_clear        (mon_clear),
      .o_irq              (o_irq)
  );

  // Partition monitors
  ahn_part_mon u_part_mon (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_alloc_valid  (i_alloc_valid),
      .i_alloc        (i_alloc),
      .i_retire_valid (i_retire_valid),
      .i_retire       (i_retire),
      .i_issue_valid  (i_issue_valid),
      .i_issue        (i_issue),
      .i_snapshot     (mon_snapshot),
      .i_clear        (mon_clear),
      .o_trackers     (mon_trackers),
      .o_trackers_peak(mon_trackers_peak),
      .o_reads        (mon_reads),
      .o_writes       (mon_writes)
  );

endmodule

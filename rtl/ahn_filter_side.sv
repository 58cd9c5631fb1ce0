// Hazard chains, snoop filter and back-invalidation, which serialize each
// line and look it up
module ahn_filter_side
  import ahn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic    i_alloc_valid,
    input alloc_t  i_alloc,
    input logic    i_retire_valid,
    input retire_t i_retire,

    // Lookups and updates
    input  id_mask_t i_lookup_excl,
    input  logic     i_update_valid,
    input  sf_req_t  i_update,
    output logic     o_update_ready,
    output logic     o_sf_rsp_valid,
    output sf_rsp_t  o_sf_rsp,

    // Filter control and status
    output logic       o_init_done,
    output sf_stat_t   o_stat,
    input  sf_ctrl_t   i_ctrl,
    output err_event_t o_err,

    // Back-invalidation snoops and memory writes
    output logic      o_snp_job_valid,
    output snp_job_t  o_snp_job,
    input  logic      i_snp_job_ready,
    input  logic      i_snp_done_valid,
    input  snp_done_t i_snp_done,
    output logic      o_mem_req_valid,
    output mem_req_t  o_mem_req,
    input  logic      i_mem_req_ready,
    input  logic      i_mem_done_valid,
    input  mem_done_t i_mem_done,
    output logic      o_db_clear_valid,
    output id_t       o_db_clear_id,

    // Heads that back-invalidation waits on
    output logic                                         o_found_valid,
    output hazard_found_t                                o_found,
    output logic          [NUM_REQ_ID-1:0][NUM_PART-1:0] o_waiter_part,
    output logic          [NUM_REQ_ID-1:0][NUM_PART-1:0] o_waiter_top
);

  logic                          update_queue_empty;
  logic                          update_queue_full;
  logic                          update_pop;
  logic           [         1:0] update_queue_count;
  sf_req_t                       update_head;
  logic                          sf_update_ready;
  logic                          lookup_valid;
  sf_req_t                       lookup;
  sf_req_t                       sf_lookup;
  logic                          lookup_ready;
  logic                          victim_valid;
  victim_t                       victim;
  binv_slot_t     [NUM_BINV-1:0] binv_slots;
  logic           [NUM_BINV-1:0] binv_free;
  logic           [NUM_BINV-1:0] binv_retire;
  logic                          search_valid;
  hazard_search_t                search;

  // Hazard chains
  ahn_hazard u_hazard (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_alloc_valid (i_alloc_valid),
      .i_alloc       (i_alloc),
      .o_lookup_valid(lookup_valid),
      .o_lookup      (lookup),
      .i_lookup_ready(lookup_ready),
      .i_sf_rsp_valid(o_sf_rsp_valid),
      .i_sf_rsp      (o_sf_rsp),
      .i_retire_valid(i_retire_valid),
      .i_retire      (i_retire),
      .i_search_valid(search_valid),
      .i_search      (search),
      .o_found_valid (o_found_valid),
      .o_found       (o_found),
      .o_waiter_part (o_waiter_part),
      .o_waiter_top  (o_waiter_top)
  );

  // The tracker marks an exclusive CleanUnique, which the filter must not
  // allocate for, since its pass or fail is decided only at the tracker.
  always_comb begin
    sf_lookup = lookup;
    sf_lookup.excl = i_lookup_excl[lookup.id];
  end

  // Tracker updates
  // An update enters the filter from this queue rather than straight from
  // the tracker's pick, which settles late in the cycle, because the filter
  // turns its S1 choice into the macro enables in the same cycle. The queue
  // holds two so that updates still pass at one per cycle.
  ahn_fifo #(
      .WIDTH($bits(sf_req_t)),
      .DEPTH(2)
  ) u_update_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_update_valid && o_update_ready),
      .i_data (i_update),
      .i_pop  (update_pop),
      .o_data (update_head),
      .o_empty(update_queue_empty),
      .o_full (update_queue_full),
      .o_count(update_queue_count)
  );

  assign o_update_ready = !update_queue_full;
  assign update_pop = !update_queue_empty && sf_update_ready;

  logic unused_update_count;
  assign unused_update_count = ^update_queue_count;

  // Snoop filter
  ahn_sf u_sf (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_lookup_valid(lookup_valid),
      .i_lookup      (sf_lookup),
      .o_lookup_ready(lookup_ready),
      .i_update_valid(!update_queue_empty),
      .i_update      (update_head),
      .o_update_ready(sf_update_ready),
      .o_rsp_valid   (o_sf_rsp_valid),
      .o_rsp         (o_sf_rsp),
      .o_victim_valid(victim_valid),
      .o_victim      (victim),
      .i_binv_slots  (binv_slots),
      .i_binv_free   (binv_free),
      .i_binv_retire (binv_retire),
      .o_init_done   (o_init_done),
      .o_stat        (o_stat),
      .i_ctrl        (i_ctrl),
      .o_err         (o_err)
  );

  // Back-invalidation
  ahn_binv u_binv (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_victim_valid  (victim_valid),
      .i_victim        (victim),
      .o_slots         (binv_slots),
      .o_free          (binv_free),
      .o_slot_retire   (binv_retire),
      .o_search_valid  (search_valid),
      .o_search        (search),
      .i_found_valid   (o_found_valid),
      .i_found         (o_found),
      .i_retire_valid  (i_retire_valid),
      .i_retire        (i_retire),
      .o_snp_job_valid (o_snp_job_valid),
      .o_snp_job       (o_snp_job),
      .i_snp_job_ready (i_snp_job_ready),
      .i_snp_done_valid(i_snp_done_valid),
      .i_snp_done      (i_snp_done),
      .o_mem_req_valid (o_mem_req_valid),
      .o_mem_req       (o_mem_req),
      .i_mem_req_ready (i_mem_req_ready),
      .i_mem_done_valid(i_mem_done_valid),
      .i_mem_done      (i_mem_done),
      .o_db_clear_valid(o_db_clear_valid),
      .o_db_clear_id   (o_db_clear_id)
  );

endmodule

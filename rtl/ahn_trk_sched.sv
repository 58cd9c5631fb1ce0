// Pick-one scheduler over tracker entries. Entries are split into groups, and
// a round-robin pick among groups runs beside one inside every group, which
// keeps the search short at the full width. The pointers stay on a pick that
// was not taken, so the pick holds until it is accepted.
module ahn_trk_sched #(
    parameter  int unsigned WIDTH   = 88,
    parameter  int unsigned GROUP   = 11,
    localparam int unsigned GROUPS  = (WIDTH + GROUP - 1) / GROUP,
    localparam int unsigned INDEX_W = $clog2(WIDTH),
    localparam int unsigned LOCAL_W = (GROUP > 1) ? $clog2(GROUP) : 1,
    localparam int unsigned GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [  WIDTH-1:0] i_request,
    input  logic               i_accept,
    output logic               o_valid,
    output logic [  WIDTH-1:0] o_grant,
    output logic [INDEX_W-1:0] o_index
);

  localparam int unsigned PADDED = GROUPS * GROUP;

  logic [PADDED-1:0] request;
  logic [GROUPS-1:0][GROUP-1:0] group_request;
  logic [GROUPS-1:0] group_any;
  logic [GROUPS-1:0][GROUP-1:0] local_pick;
  logic [GROUPS-1:0][LOCAL_W-1:0] local_index;
  logic [GROUPS-1:0] group_pick;
  logic [GROUP_W-1:0] group_index;
  logic [PADDED-1:0] grant;

  logic [GROUP_W-1:0] group_ptr_r;
  logic [GROUPS-1:0][LOCAL_W-1:0] local_ptr_r;

  // First set bit at or after the pointer, wrapping around
  function automatic logic [GROUP-1:0] pick_local(input logic [GROUP-1:0] req,
                                                  input logic [LOCAL_W-1:0] ptr);
    logic [GROUP-1:0] upper;
    logic [GROUP-1:0] from;
    upper = req & ~((GROUP'(1) << ptr) - 1'b1);
    from = (upper != '0) ? upper : req;
    pick_local = from & (~from + 1'b1);
  endfunction

  function automatic logic [GROUPS-1:0] pick_group(input logic [GROUPS-1:0] req,
                                                   input logic [GROUP_W-1:0] ptr);
    logic [GROUPS-1:0] upper;
    logic [GROUPS-1:0] from;
    upper = req & ~((GROUPS'(1) << ptr) - 1'b1);
    from = (upper != '0) ? upper : req;
    pick_group = from & (~from + 1'b1);
  endfunction

  // Inside each group
  assign request = PADDED'(i_request);
  assign group_request = request;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_any[g]   = |group_request[g];
      local_pick[g]  = pick_local(group_request[g], local_ptr_r[g]);
      local_index[g] = '0;
      for (int i = 0; i < GROUP; i++) begin
        if (local_pick[g][i]) begin
          local_index[g] = local_index[g] | LOCAL_W'(i);
        end
      end
    end
  end

  // Among groups
  assign group_pick = pick_group(group_any, group_ptr_r);

  always_comb begin
    group_index = '0;
    for (int g = 0; g < GROUPS; g++) begin
      if (group_pick[g]) begin
        group_index = group_index | GROUP_W'(g);
      end
    end
  end

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      grant[g*GROUP+:GROUP] = group_pick[g] ? local_pick[g] : '0;
    end
  end

  assign o_valid = |group_any;
  assign o_grant = grant[WIDTH-1:0];

  always_comb begin
    o_index = '0;
    for (int n = 0; n < WIDTH; n++) begin
      if (grant[n]) begin
        o_index = o_index | INDEX_W'(n);
      end
    end
  end

  // Pointers move past a pick only once it is accepted
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_ptr_r <= '0;
      local_ptr_r <= '0;
    end else if (o_valid) begin
      if (!i_accept) begin
        group_ptr_r <= group_index;
        local_ptr_r[group_index] <= local_index[group_index];
      end else begin
        group_ptr_r <= (group_index == GROUP_W'(GROUPS - 1)) ? '0 : group_index + 1'b1;
        local_ptr_r[group_index] <= (local_index[group_index] == LOCAL_W'(GROUP - 1)) ? '0 :
            local_index[group_index] + 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_request) == '0);
  a_valid_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == (o_grant != '0));
  a_accept_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_accept |-> o_valid);
  a_hold_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_valid && !i_accept) |=>
      ((i_request & $past(
      o_grant
  )) == '0) || (o_grant == $past(
      o_grant
  )));
`endif

endmodule

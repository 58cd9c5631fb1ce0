// Synchronous FIFO on flops
module ahn_fifo #(
  parameter int unsigned WIDTH = 8,
  parameter int unsigned DEPTH = 4,
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
  input  logic               i_clk,
  input  logic               i_rst_n,
  input  logic               i_push,
  input  logic [WIDTH-1:0]   i_data,
  input  logic               i_pop,
  output logic [WIDTH-1:0]   o_data,
  output logic               o_empty,
  output logic               o_full,
  output logic [COUNT_W-1:0] o_count
);

  logic [DEPTH-1:0][WIDTH-1:0] storage_r;
  logic [PTR_W-1:0] write_ptr_r;
  logic [PTR_W-1:0] read_ptr_r;
  logic [COUNT_W-1:0] count_r;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    if (ptr == PTR_W'(DEPTH - 1)) begin
      next_ptr = '0;
    end else begin
      next_ptr = ptr + 1'b1;
    end
  endfunction

  // Pointers and count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r <= '0;
      count_r <= '0;
    end else begin
      if (i_push) begin
        write_ptr_r <= next_ptr(write_ptr_r);
      end
      if (i_pop) begin
        read_ptr_r <= next_ptr(read_ptr_r);
      end
      count_r <= count_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
    end
  end

  // Storage
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      storage_r[write_ptr_r] <= i_data;
    end
  end

  assign o_data = storage_r[read_ptr_r];
  assign o_empty = (count_r == '0);
  assign o_full = (count_r == COUNT_W'(DEPTH));
  assign o_count = count_r;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (!o_full || i_pop));
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty);
`endif

endmodule

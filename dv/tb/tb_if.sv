// Clock, reset and interrupt seen by the test sequences
interface tb_if;
  logic clk;
  logic rst_n = 1'b0;
  logic irq;
endinterface

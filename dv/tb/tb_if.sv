// Clock, reset, interrupt and the filter checkpoint handshake seen by the test sequences
interface tb_if;
  logic clk;
  logic rst_n = 1'b0;
  logic irq;
  int sf_check_req = 0;
  int sf_check_done = 0;
endinterface

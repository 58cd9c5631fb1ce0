// Clock, reset, interrupt and the filter checkpoint and error injection handshakes seen by the test sequences
interface tb_if;
  logic clk;
  logic rst_n = 1'b0;
  logic irq;
  int sf_check_req = 0;
  int sf_check_done = 0;
  int sf_flip_req = 0;
  int sf_flip_done = 0;
  int sf_flip_set = 0;
  longint sf_flip_line = -1;
  int sf_flip_way = -1;

  // Handshake state of the other side, for tests that time a reset against it
  logic axi_rvalid;
  logic axi_rready;
  logic axi_bvalid;
  logic axi_bready;
  logic apb_setup;
  logic apb_access;
  logic rx_valid;
  logic tx_lcrdv;
endinterface

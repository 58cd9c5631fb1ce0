// Pin bundles between tb_top and the models

typedef struct packed {
  logic      txreq_valid;
  req_flit_t txreq;
  logic      txrsp_valid;
  rsp_flit_t txrsp;
  logic      txsnp_valid;
  snp_flit_t txsnp;
  logic      txdat_valid;
  dat_flit_t txdat;
  logic      rxreq_lcrdv;
  logic      rxrsp_lcrdv;
  logic      rxdat_lcrdv;
  logic      apb_pready;
} dut_out_t;

typedef struct packed {
  logic      rxreq_valid;
  req_flit_t rxreq;
  logic      rxrsp_valid;
  rsp_flit_t rxrsp;
  logic      rxdat_valid;
  dat_flit_t rxdat;
  logic      txreq_lcrdv;
  logic      txrsp_lcrdv;
  logic      txsnp_lcrdv;
  logic      txdat_lcrdv;
} dut_in_t;

typedef struct packed {
  logic                 awvalid;
  logic [AXI_WID_W-1:0] awid;
  pa_t                  awaddr;
  logic [7:0]           awlen;
  logic [2:0]           awsize;
  logic [1:0]           awburst;
  logic [3:0]           awcache;
  logic [2:0]           awprot;
  qos_t                 awqos;
  logic                 wvalid;
  data_t                wdata;
  be_t                  wstrb;
  logic                 wlast;
  logic                 bready;
  logic                 arvalid;
  logic [AXI_RID_W-1:0] arid;
  pa_t                  araddr;
  logic [7:0]           arlen;
  logic [2:0]           arsize;
  logic [1:0]           arburst;
  logic [3:0]           arcache;
  logic [2:0]           arprot;
  qos_t                 arqos;
  logic                 rready;
} axi_out_t;

typedef struct packed {
  logic                 awready;
  logic                 wready;
  logic                 bvalid;
  logic [AXI_WID_W-1:0] bid;
  logic [1:0]           bresp;
  logic                 arready;
  logic                 rvalid;
  logic [AXI_RID_W-1:0] rid;
  data_t                rdata;
  logic [1:0]           rresp;
  logic                 rlast;
} axi_in_t;

typedef struct packed {
  logic write;
  logic [APB_ADDR_W-1:0] addr;
  logic [31:0] wdata;
} apb_op_t;

typedef struct packed {
  logic [31:0] rdata;
  logic slverr;
  int wait_cycles;
  logic dropped;
} apb_res_t;

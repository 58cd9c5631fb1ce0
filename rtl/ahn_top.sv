// Angler-HN home node slice
module ahn_top
  import ahn_pkg::*;
#(
  parameter mem_port_e MEM_PORT = MEM_PORT_MESH
) (
  input  logic                 i_clk,
  input  logic                 i_rst_n,

  // Straps
  input  node_t                i_home_nid,
  input  logic [SLICE_W-1:0]   i_slice_id,
  input  node_t                i_sn_nid,
  input  node_t                i_rn_base,

  // RXREQ
  input  logic                 i_rxreq_valid,
  input  req_flit_t            i_rxreq_flit,
  output logic                 o_rxreq_lcrdv,

  // RXRSP
  input  logic                 i_rxrsp_valid,
  input  rsp_flit_t            i_rxrsp_flit,
  output logic                 o_rxrsp_lcrdv,

  // RXDAT
  input  logic                 i_rxdat_valid,
  input  dat_flit_t            i_rxdat_flit,
  output logic                 o_rxdat_lcrdv,

  // TXREQ
  output logic                 o_txreq_valid,
  output req_flit_t            o_txreq_flit,
  input  logic                 i_txreq_lcrdv,

  // TXRSP
  output logic                 o_txrsp_valid,
  output rsp_flit_t            o_txrsp_flit,
  input  logic                 i_txrsp_lcrdv,

  // TXSNP
  output logic                 o_txsnp_valid,
  output snp_flit_t            o_txsnp_flit,
  input  logic                 i_txsnp_lcrdv,

  // TXDAT
  output logic                 o_txdat_valid,
  output dat_flit_t            o_txdat_flit,
  input  logic                 i_txdat_lcrdv,

  // AXI4 write address
  output logic                 o_axi_awvalid,
  input  logic                 i_axi_awready,
  output logic [AXI_WID_W-1:0] o_axi_awid,
  output pa_t                  o_axi_awaddr,
  output logic [7:0]           o_axi_awlen,
  output logic [2:0]           o_axi_awsize,
  output logic [1:0]           o_axi_awburst,
  output logic [3:0]           o_axi_awcache,
  output logic [2:0]           o_axi_awprot,
  output qos_t                 o_axi_awqos,

  // AXI4 write data
  output logic                 o_axi_wvalid,
  input  logic                 i_axi_wready,
  output data_t                o_axi_wdata,
  output be_t                  o_axi_wstrb,
  output logic                 o_axi_wlast,

  // AXI4 write response
  input  logic                 i_axi_bvalid,
  output logic                 o_axi_bready,
  input  logic [AXI_WID_W-1:0] i_axi_bid,
  input  logic [1:0]           i_axi_bresp,

  // AXI4 read address
  output logic                 o_axi_arvalid,
  input  logic                 i_axi_arready,
  output logic [AXI_RID_W-1:0] o_axi_arid,
  output pa_t                  o_axi_araddr,
  output logic [7:0]           o_axi_arlen,
  output logic [2:0]           o_axi_arsize,
  output logic [1:0]           o_axi_arburst,
  output logic [3:0]           o_axi_arcache,
  output logic [2:0]           o_axi_arprot,
  output qos_t                 o_axi_arqos,

  // AXI4 read data
  input  logic                 i_axi_rvalid,
  output logic                 o_axi_rready,
  input  logic [AXI_RID_W-1:0] i_axi_rid,
  input  data_t                i_axi_rdata,
  input  logic [1:0]           i_axi_rresp,
  input  logic                 i_axi_rlast,

  // APB4
  input  logic                 i_apb_psel,
  input  logic                 i_apb_penable,
  input  logic                 i_apb_pwrite,
  input  logic [APB_ADDR_W-1:0] i_apb_paddr,
  input  logic [31:0]          i_apb_pwdata,
  input  logic [3:0]           i_apb_pstrb,
  input  logic [2:0]           i_apb_pprot,
  output logic                 o_apb_pready,
  output logic [31:0]          o_apb_prdata,
  output logic                 o_apb_pslverr,

  // Error interrupt
  output logic                 o_irq
);

endmodule

// =============================================================================
// wry_mdmem.sv : AXI4 manager for the metadata table
// =============================================================================

module wry_mdmem
  import wry_pkg::*;
(
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  wry_cfg_t              cfg_i,
  input  logic                  fill_req_valid_i,
  output logic                  fill_req_ready_o,
  input  wry_fill_req_t         fill_req_i,
  output logic                  fill_rsp_valid_o,
  input  logic                  fill_rsp_ready_i,
  output wry_fill_rsp_t         fill_rsp_o,
  input  logic                  wb_req_valid_i,
  output logic                  wb_req_ready_o,
  input  wry_wb_req_t           wb_req_i,
  output logic                  wb_rsp_valid_o,
  output wry_wb_rsp_t           wb_rsp_o,
  output logic                  err_valid_o,
  output logic [PART_W-1:0]     err_part_o,
  output logic                  m_axi_awvalid_o,
  input  logic                  m_axi_awready_i,
  output logic [AXI_ID_W-1:0]   m_axi_awid_o,
  output logic [AXI_ADDR_W-1:0] m_axi_awaddr_o,
  output logic [7:0]            m_axi_awlen_o,
  output logic [2:0]            m_axi_awsize_o,
  output logic [1:0]            m_axi_awburst_o,
  output logic [3:0]            m_axi_awcache_o,
  output logic [2:0]            m_axi_awprot_o,
  output logic                  m_axi_wvalid_o,
  input  logic                  m_axi_wready_i,
  output logic [AXI_DATA_W-1:0] m_axi_wdata_o,
  output logic [AXI_STRB_W-1:0] m_axi_wstrb_o,
  output logic                  m_axi_wlast_o,
  input  logic                  m_axi_bvalid_i,
  output logic                  m_axi_bready_o,
  input  logic [AXI_ID_W-1:0]   m_axi_bid_i,
  input  logic [1:0]            m_axi_bresp_i,
  output logic                  m_axi_arvalid_o,
  input  logic                  m_axi_arready_i,
  output logic [AXI_ID_W-1:0]   m_axi_arid_o,
  output logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
  output logic [7:0]            m_axi_arlen_o,
  output logic [2:0]            m_axi_arsize_o,
  output logic [1:0]            m_axi_arburst_o,
  output logic [3:0]            m_axi_arcache_o,
  output logic [2:0]            m_axi_arprot_o,
  input  logic                  m_axi_rvalid_i,
  output logic                  m_axi_rready_o,
  input  logic [AXI_ID_W-1:0]   m_axi_rid_i,
  input  logic [AXI_DATA_W-1:0] m_axi_rdata_i,
  input  logic [1:0]            m_axi_rresp_i,
  input  logic                  m_axi_rlast_i,
  output wry_pmu_mem_t          pmu_o
);

  assign fill_req_ready_o = 1'b0;
  assign fill_rsp_valid_o = 1'b0;
  assign fill_rsp_o       = '0;
  assign wb_req_ready_o   = 1'b0;
  assign wb_rsp_valid_o   = 1'b0;
  assign wb_rsp_o         = '0;
  assign err_valid_o      = 1'b0;
  assign err_part_o       = '0;
  assign m_axi_awvalid_o  = 1'b0;
  assign m_axi_awid_o     = '0;
  assign m_axi_awaddr_o   = '0;
  assign m_axi_awlen_o    = '0;
  assign m_axi_awsize_o   = '0;
  assign m_axi_awburst_o  = '0;
  assign m_axi_awcache_o  = '0;
  assign m_axi_awprot_o   = '0;
  assign m_axi_wvalid_o   = 1'b0;
  assign m_axi_wdata_o    = '0;
  assign m_axi_wstrb_o    = '0;
  assign m_axi_wlast_o    = 1'b0;
  assign m_axi_bready_o   = 1'b0;
  assign m_axi_arvalid_o  = 1'b0;
  assign m_axi_arid_o     = '0;
  assign m_axi_araddr_o   = '0;
  assign m_axi_arlen_o    = '0;
  assign m_axi_arsize_o   = '0;
  assign m_axi_arburst_o  = '0;
  assign m_axi_arcache_o  = '0;
  assign m_axi_arprot_o   = '0;
  assign m_axi_rready_o   = 1'b0;
  assign pmu_o            = '0;

endmodule

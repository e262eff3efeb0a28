// Placeholder for bmj_dma with its final ports
module bmj_dma
  import bmj_pkg::*;
#(
    parameter int DATA_W = 256,
    parameter int N_RTAG = 64,
    parameter int N_WBURST = 128,
    parameter int N_RDQ = 3,
    parameter int N_WRQ = 3,
    parameter int FB_ADDR_W = 11
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [N_RDQ-1:0] i_rd_valid,
    output logic [N_RDQ-1:0] o_rd_ready,
    input dma_rd_req_t [N_RDQ-1:0] i_rd_req,
    output logic [N_RDQ-1:0] o_rdd_valid,
    output logic [DATA_W-1:0] o_rdd_data,
    output logic [DATA_W/8-1:0] o_rdd_keep,
    output dma_rd_meta_t o_rdd_meta,
    input logic [N_WRQ-1:0] i_wr_valid,
    output logic [N_WRQ-1:0] o_wr_ready,
    input dma_wr_req_t [N_WRQ-1:0] i_wr_req,
    output logic [N_WRQ-1:0] o_wrr_valid,
    output dma_wr_resp_t o_wrr,
    output logic o_fb_rd_en,
    output logic [FB_ADDR_W-1:0] o_fb_rd_addr,
    input logic [DATA_W-1:0] i_fb_rd_data,
    output logic [AXI_ID_W-1:0] o_m_awid,
    output logic [63:0] o_m_awaddr,
    output logic [7:0] o_m_awlen,
    output logic [2:0] o_m_awsize,
    output logic [1:0] o_m_awburst,
    output logic o_m_awvalid,
    input logic i_m_awready,
    output logic [DATA_W-1:0] o_m_wdata,
    output logic [DATA_W/8-1:0] o_m_wstrb,
    output logic o_m_wlast,
    output logic o_m_wvalid,
    input logic i_m_wready,
    input logic [AXI_ID_W-1:0] i_m_bid,
    input logic [1:0] i_m_bresp,
    input logic i_m_bvalid,
    output logic o_m_bready,
    output logic [AXI_ID_W-1:0] o_m_arid,
    output logic [63:0] o_m_araddr,
    output logic [7:0] o_m_arlen,
    output logic [2:0] o_m_arsize,
    output logic [1:0] o_m_arburst,
    output logic o_m_arvalid,
    input logic i_m_arready,
    input logic [AXI_ID_W-1:0] i_m_rid,
    input logic [DATA_W-1:0] i_m_rdata,
    input logic [1:0] i_m_rresp,
    input logic i_m_rlast,
    input logic i_m_rvalid,
    output logic o_m_rready
);

  assign o_rd_ready = '0;
  assign o_rdd_valid = '0;
  assign o_rdd_data = '0;
  assign o_rdd_keep = '0;
  assign o_rdd_meta = '0;
  assign o_wr_ready = '0;
  assign o_wrr_valid = '0;
  assign o_wrr = '0;
  assign o_fb_rd_en = '0;
  assign o_fb_rd_addr = '0;
  assign o_m_awid = '0;
  assign o_m_awaddr = '0;
  assign o_m_awlen = '0;
  assign o_m_awsize = '0;
  assign o_m_awburst = '0;
  assign o_m_awvalid = '0;
  assign o_m_wdata = '0;
  assign o_m_wstrb = '0;
  assign o_m_wlast = '0;
  assign o_m_wvalid = '0;
  assign o_m_bready = '0;
  assign o_m_arid = '0;
  assign o_m_araddr = '0;
  assign o_m_arlen = '0;
  assign o_m_arsize = '0;
  assign o_m_arburst = '0;
  assign o_m_arvalid = '0;
  assign o_m_rready = '0;

endmodule

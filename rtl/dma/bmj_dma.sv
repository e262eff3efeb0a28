// DMA engines between the block's clients and the AXI4 host port
module bmj_dma
  import bmj_pkg::*;
#(
    parameter int DATA_W = 256,
    parameter int N_RTAG = 64,
    parameter int N_WBURST = 128,
    parameter int N_RDQ = 3,
    parameter int N_WRQ = 4,
    parameter int FB_ADDR_W = 11,
    localparam int TAG_USED_W = $clog2(N_RTAG + 1),
    localparam int BURSTS_USED_W = $clog2(N_WBURST + 1)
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
    output logic [N_WRQ-1:0] o_src_valid,
    output logic [7:0] o_src_user,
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
    output logic o_m_rready,
    output logic [TAG_USED_W-1:0] o_tags_used,
    output logic [BURSTS_USED_W-1:0] o_bursts_used
);

  bmj_dma_rd #(
      .DATA_W(DATA_W),
      .N_RTAG(N_RTAG),
      .N_RDQ (N_RDQ)
  ) u_rd (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rd_valid (i_rd_valid),
      .o_rd_ready (o_rd_ready),
      .i_rd_req   (i_rd_req),
      .o_rdd_valid(o_rdd_valid),
      .o_rdd_data (o_rdd_data),
      .o_rdd_keep (o_rdd_keep),
      .o_rdd_meta (o_rdd_meta),
      .o_m_arid   (o_m_arid),
      .o_m_araddr (o_m_araddr),
      .o_m_arlen  (o_m_arlen),
      .o_m_arsize (o_m_arsize),
      .o_m_arburst(o_m_arburst),
      .o_m_arvalid(o_m_arvalid),
      .i_m_arready(i_m_arready),
      .i_m_rid    (i_m_rid),
      .i_m_rdata  (i_m_rdata),
      .i_m_rresp  (i_m_rresp),
      .i_m_rlast  (i_m_rlast),
      .i_m_rvalid (i_m_rvalid),
      .o_m_rready (o_m_rready),
      .o_tags_used(o_tags_used)
  );

  bmj_dma_wr #(
      .DATA_W   (DATA_W),
      .N_WBURST (N_WBURST),
      .N_WRQ    (N_WRQ),
      .FB_ADDR_W(FB_ADDR_W)
  ) u_wr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_wr_valid  (i_wr_valid),
      .o_wr_ready  (o_wr_ready),
      .i_wr_req    (i_wr_req),
      .o_wrr_valid (o_wrr_valid),
      .o_wrr       (o_wrr),
      .o_src_valid (o_src_valid),
      .o_src_user  (o_src_user),
      .o_fb_rd_en  (o_fb_rd_en),
      .o_fb_rd_addr(o_fb_rd_addr),
      .i_fb_rd_data(i_fb_rd_data),
      .o_m_awid    (o_m_awid),
      .o_m_awaddr  (o_m_awaddr),
      .o_m_awlen   (o_m_awlen),
      .o_m_awsize  (o_m_awsize),
      .o_m_awburst (o_m_awburst),
      .o_m_awvalid (o_m_awvalid),
      .i_m_awready (i_m_awready),
      .o_m_wdata   (o_m_wdata),
      .o_m_wstrb   (o_m_wstrb),
      .o_m_wlast   (o_m_wlast),
      .o_m_wvalid  (o_m_wvalid),
      .i_m_wready  (i_m_wready),
      .i_m_bid     (i_m_bid),
      .i_m_bresp   (i_m_bresp),
      .i_m_bvalid  (i_m_bvalid),
      .o_m_bready  (o_m_bready),
      .o_bursts_used(o_bursts_used)
  );

  // Checks
`ifndef SYNTHESIS
  a_params :
  assert property (@(posedge i_clk) ((DATA_W == 256) || (DATA_W == 64)) && (N_RTAG <= 64) &&
      (N_WRQ <= 64));
`endif

endmodule

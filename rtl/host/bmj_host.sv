// Placeholder for bmj_host with its final ports
module bmj_host
  import bmj_pkg::*;
#(
    parameter int DATA_W = 256,
    parameter int N_QP = 64,
    parameter int N_CONN = 8192
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,
    input logic [63:0] i_time_ns,
    output cfg_t o_cfg,
    input logic [LITE_ADDR_W-1:0] i_s_awaddr,
    input logic i_s_awvalid,
    output logic o_s_awready,
    input logic [31:0] i_s_wdata,
    input logic [3:0] i_s_wstrb,
    input logic i_s_wvalid,
    output logic o_s_wready,
    output logic [1:0] o_s_bresp,
    output logic o_s_bvalid,
    input logic i_s_bready,
    input logic [LITE_ADDR_W-1:0] i_s_araddr,
    input logic i_s_arvalid,
    output logic o_s_arready,
    output logic [31:0] o_s_rdata,
    output logic [1:0] o_s_rresp,
    output logic o_s_rvalid,
    input logic i_s_rready,
    output logic [IRQ_VEC_W-1:0] o_irq_vector,
    output logic o_irq_valid,
    input logic i_irq_ready,
    output logic o_rd_valid,
    input logic i_rd_ready,
    output dma_rd_req_t o_rd_req,
    input logic i_rdd_valid,
    input logic [DATA_W-1:0] i_rdd_data,
    input logic [DATA_W/8-1:0] i_rdd_keep,
    input dma_rd_meta_t i_rdd_meta,
    output logic o_wr_valid,
    input logic i_wr_ready,
    output dma_wr_req_t o_wr_req,
    input logic i_wrr_valid,
    input dma_wr_resp_t i_wrr,
    output logic o_ev_valid,
    input logic i_ev_ready,
    output host_event_t o_ev,
    output logic o_space_ok,
    output logic o_send_valid,
    input logic i_send_ready,
    output send_req_t o_send,
    input logic i_send_resp_valid,
    input logic i_send_resp_ok,
    output logic o_raw_post_valid,
    input logic i_raw_post_ready,
    output raw_req_t o_raw_post,
    output logic o_raw_send_valid,
    input logic i_raw_send_ready,
    output raw_req_t o_raw_send,
    input logic i_rx_cpl_valid,
    input cpl_req_t i_rx_cpl,
    input logic i_place_cpl_valid,
    output logic o_place_cpl_ready,
    input cpl_req_t i_place_cpl,
    input logic i_tx_cpl_valid,
    output logic o_tx_cpl_ready,
    input cpl_req_t i_tx_cpl,
    input logic i_conn_cpl_valid,
    output logic o_conn_cpl_ready,
    input cpl_req_t i_conn_cpl,
    input logic i_exc_cpl_valid,
    output logic o_exc_cpl_ready,
    input cpl_req_t i_exc_cpl,
    output logic [4:0] o_stat_rd_idx,
    input logic [63:0] i_stat_rd_value
);

  assign o_cfg = '0;
  assign o_s_awready = '0;
  assign o_s_wready = '0;
  assign o_s_bresp = '0;
  assign o_s_bvalid = '0;
  assign o_s_arready = '0;
  assign o_s_rdata = '0;
  assign o_s_rresp = '0;
  assign o_s_rvalid = '0;
  assign o_irq_vector = '0;
  assign o_irq_valid = '0;
  assign o_rd_valid = '0;
  assign o_rd_req = '0;
  assign o_wr_valid = '0;
  assign o_wr_req = '0;
  assign o_ev_valid = '0;
  assign o_ev = '0;
  assign o_space_ok = '0;
  assign o_send_valid = '0;
  assign o_send = '0;
  assign o_raw_post_valid = '0;
  assign o_raw_post = '0;
  assign o_raw_send_valid = '0;
  assign o_raw_send = '0;
  assign o_place_cpl_ready = '0;
  assign o_tx_cpl_ready = '0;
  assign o_conn_cpl_ready = '0;
  assign o_exc_cpl_ready = '0;
  assign o_stat_rd_idx = '0;

endmodule

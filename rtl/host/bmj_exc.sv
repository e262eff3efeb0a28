// Placeholder for bmj_exc with its final ports
module bmj_exc
  import bmj_pkg::*;
#(
    parameter int DATA_W = 256
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,
    input logic i_exc_valid,
    input exc_notice_t i_exc,
    output logic o_free_valid,
    output logic [SLOT_W-1:0] o_free_slot,
    input logic i_raw_post_valid,
    output logic o_raw_post_ready,
    input raw_req_t i_raw_post,
    input logic i_raw_send_valid,
    output logic o_raw_send_ready,
    input raw_req_t i_raw_send,
    output logic o_wr_valid,
    input logic i_wr_ready,
    output dma_wr_req_t o_wr_req,
    input logic i_wrr_valid,
    input dma_wr_resp_t i_wrr,
    output logic o_rd_valid,
    input logic i_rd_ready,
    output dma_rd_req_t o_rd_req,
    input logic i_rdd_valid,
    input logic [DATA_W-1:0] i_rdd_data,
    input logic [DATA_W/8-1:0] i_rdd_keep,
    input dma_rd_meta_t i_rdd_meta,
    output logic o_raw_valid,
    input logic i_raw_ready,
    output logic [DATA_W-1:0] o_raw_data,
    output logic [DATA_W/8-1:0] o_raw_keep,
    output logic o_raw_last,
    output logic o_cpl_valid,
    input logic i_cpl_ready,
    output cpl_req_t o_cpl,
    output logic [N_STATS-1:0] o_stat_inc
);

  assign o_free_valid = '0;
  assign o_free_slot = '0;
  assign o_raw_post_ready = '0;
  assign o_raw_send_ready = '0;
  assign o_wr_valid = '0;
  assign o_wr_req = '0;
  assign o_rd_valid = '0;
  assign o_rd_req = '0;
  assign o_raw_valid = '0;
  assign o_raw_data = '0;
  assign o_raw_keep = '0;
  assign o_raw_last = '0;
  assign o_cpl_valid = '0;
  assign o_cpl = '0;
  assign o_stat_inc = '0;

endmodule

// Placeholder for bmj_tx_build with its final ports
module bmj_tx_build
  import bmj_pkg::*;
#(
    parameter int DATA_W = 256,
    parameter int N_CONN = 8192,
    parameter int N_RING = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    output logic o_init_done,
    input cfg_t i_cfg,
    input stamp_t i_cycle,
    input logic [63:0] i_time_ns,
    input logic i_send_valid,
    output logic o_send_ready,
    input send_req_t i_send,
    output logic o_send_resp_valid,
    output logic o_send_resp_ok,
    input logic i_grant_valid,
    output logic o_grant_ready,
    input grant_t i_grant,
    output logic o_txev_valid,
    input logic i_txev_ready,
    output tx_event_t o_txev,
    output logic o_sched_valid,
    output sched_msg_t o_sched,
    input logic i_snoop_valid,
    input sched_msg_t i_snoop,
    input logic i_seg_valid,
    input seg_cmd_t i_seg,
    output logic o_seg_space_ok,
    input logic i_ack_valid,
    input ack_req_t i_ack,
    input logic i_rst_valid,
    input rst_req_t i_rst,
    input logic i_retire_valid,
    input retire_t i_retire,
    output logic o_cpl_valid,
    input logic i_cpl_ready,
    output cpl_req_t o_cpl,
    output logic o_rd_valid,
    input logic i_rd_ready,
    output dma_rd_req_t o_rd_req,
    input logic i_rdd_valid,
    input logic [DATA_W-1:0] i_rdd_data,
    input logic [DATA_W/8-1:0] i_rdd_keep,
    input dma_rd_meta_t i_rdd_meta,
    input logic i_raw_valid,
    output logic o_raw_ready,
    input logic [DATA_W-1:0] i_raw_data,
    input logic [DATA_W/8-1:0] i_raw_keep,
    input logic i_raw_last,
    output logic [DATA_W-1:0] o_tx_tdata,
    output logic [DATA_W/8-1:0] o_tx_tkeep,
    output logic o_tx_tlast,
    output logic o_tx_tuser,
    output logic o_tx_tvalid,
    input logic i_tx_tready,
    input logic i_barrier_valid,
    input barrier_req_t i_barrier,
    output logic o_barrier_ack,
    output logic [N_STATS-1:0] o_stat_inc
);

  assign o_init_done = '0;
  assign o_send_ready = '0;
  assign o_send_resp_valid = '0;
  assign o_send_resp_ok = '0;
  assign o_grant_ready = '0;
  assign o_txev_valid = '0;
  assign o_txev = '0;
  assign o_sched_valid = '0;
  assign o_sched = '0;
  assign o_seg_space_ok = '0;
  assign o_cpl_valid = '0;
  assign o_cpl = '0;
  assign o_rd_valid = '0;
  assign o_rd_req = '0;
  assign o_raw_ready = '0;
  assign o_tx_tdata = '0;
  assign o_tx_tkeep = '0;
  assign o_tx_tlast = '0;
  assign o_tx_tuser = '0;
  assign o_tx_tvalid = '0;
  assign o_barrier_ack = '0;
  assign o_stat_inc = '0;

endmodule

// Placeholder for bmj_tx_compute with its final ports
module bmj_tx_compute
  import bmj_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,
    input logic [TICK_W-1:0] i_now_us,
    input logic [63:0] i_time_ns,
    input logic i_x_valid,
    input pipe_ev_t i_x_ev,
    input tmpl_t i_x_tmpl,
    input rxs_t i_x_rxs,
    input cong_t i_x_cong,
    input txs_t i_x_txs,
    input logic i_x_stale,
    input logic i_w_squash,
    input rx2tx_t i_rx2tx,
    output logic o_w_txs_we,
    output txs_t o_w_txs,
    output logic o_seg_valid,
    output seg_cmd_t o_seg,
    output logic o_ack_valid,
    output ack_req_t o_ack,
    output logic o_sched_valid,
    output sched_msg_t o_sched
);

  assign o_w_txs_we = '0;
  assign o_w_txs = '0;
  assign o_seg_valid = '0;
  assign o_seg = '0;
  assign o_ack_valid = '0;
  assign o_ack = '0;
  assign o_sched_valid = '0;
  assign o_sched = '0;

endmodule

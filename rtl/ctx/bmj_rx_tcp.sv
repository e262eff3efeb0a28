// Placeholder for bmj_rx_tcp with its final ports
module bmj_rx_tcp
  import bmj_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,
    input logic [TICK_W-1:0] i_now_us,
    input logic i_x_valid,
    input pipe_ev_t i_x_ev,
    input tmpl_t i_x_tmpl,
    input rxs_t i_x_rxs,
    input cong_t i_x_cong,
    input txs_t i_x_txs,
    input logic i_x_stale,
    input logic i_w_squash,
    output rx2tx_t o_rx2tx,
    output logic o_w_tmpl_we,
    output tmpl_t o_w_tmpl,
    output logic o_w_rxs_we,
    output rxs_t o_w_rxs,
    output logic o_w_cong_we,
    output cong_t o_w_cong,
    output logic o_place_valid,
    output place_cmd_t o_place,
    output logic o_rxbuf_valid,
    output rxbuf_post_t o_rxbuf,
    output logic o_tmr_valid,
    output tmr_cmd_t o_tmr_cmd,
    output logic o_retire_valid,
    output retire_t o_retire,
    output logic o_cpl_valid,
    output cpl_req_t o_cpl,
    output logic o_ins_valid,
    output lookup_cmd_t o_ins_cmd,
    output logic o_sched_valid,
    output sched_msg_t o_sched,
    output logic o_release_valid,
    output release_t o_release,
    output logic o_rst_valid,
    output rst_req_t o_rst
);

  assign o_rx2tx = '0;
  assign o_w_tmpl_we = '0;
  assign o_w_tmpl = '0;
  assign o_w_rxs_we = '0;
  assign o_w_rxs = '0;
  assign o_w_cong_we = '0;
  assign o_w_cong = '0;
  assign o_place_valid = '0;
  assign o_place = '0;
  assign o_rxbuf_valid = '0;
  assign o_rxbuf = '0;
  assign o_tmr_valid = '0;
  assign o_tmr_cmd = '0;
  assign o_retire_valid = '0;
  assign o_retire = '0;
  assign o_cpl_valid = '0;
  assign o_cpl = '0;
  assign o_ins_valid = '0;
  assign o_ins_cmd = '0;
  assign o_sched_valid = '0;
  assign o_sched = '0;
  assign o_release_valid = '0;
  assign o_release = '0;
  assign o_rst_valid = '0;
  assign o_rst = '0;

endmodule

// Placeholder for bmj_ctx with its final ports
module bmj_ctx
  import bmj_pkg::*;
#(
    parameter int N_CONN = 8192
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_rx_valid,
    input rx_event_t i_rx_event,
    input logic i_verdict_valid,
    input logic [SLOT_W-1:0] i_verdict_slot,
    input logic i_verdict_ok,
    input logic i_tmr_valid,
    output logic o_tmr_ready,
    input tmr_event_t i_tmr_event,
    input logic i_tx_valid,
    output logic o_tx_ready,
    input tx_event_t i_tx_event,
    input logic i_host_valid,
    output logic o_host_ready,
    input host_event_t i_host_event,
    input logic i_queues_ok,
    output logic o_x_valid,
    output pipe_ev_t o_x_ev,
    output tmpl_t o_x_tmpl,
    output rxs_t o_x_rxs,
    output cong_t o_x_cong,
    output txs_t o_x_txs,
    output logic o_x_stale,
    output logic o_w_squash,
    input logic i_w_tmpl_we,
    input tmpl_t i_w_tmpl,
    input logic i_w_rxs_we,
    input rxs_t i_w_rxs,
    input logic i_w_cong_we,
    input cong_t i_w_cong,
    input logic i_w_txs_we,
    input txs_t i_w_txs
);

  assign o_tmr_ready = '0;
  assign o_tx_ready = '0;
  assign o_host_ready = '0;
  assign o_x_valid = '0;
  assign o_x_ev = '0;
  assign o_x_tmpl = '0;
  assign o_x_rxs = '0;
  assign o_x_cong = '0;
  assign o_x_txs = '0;
  assign o_x_stale = '0;
  assign o_w_squash = '0;

endmodule

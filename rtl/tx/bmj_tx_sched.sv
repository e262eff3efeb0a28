// Placeholder for bmj_tx_sched with its final ports
module bmj_tx_sched
  import bmj_pkg::*;
#(
    parameter int N_CONN = 8192
) (
    input logic i_clk,
    input logic i_rst_n,
    output logic o_init_done,
    input cfg_t i_cfg,
    input logic [63:0] i_time_ns,
    input logic i_rx_msg_valid,
    input sched_msg_t i_rx_msg,
    input logic i_tx_msg_valid,
    input sched_msg_t i_tx_msg,
    input logic i_build_msg_valid,
    input sched_msg_t i_build_msg,
    output logic o_space_ok,
    output logic o_grant_valid,
    input logic i_grant_ready,
    output grant_t o_grant,
    input logic i_barrier_valid,
    input barrier_req_t i_barrier,
    output logic o_barrier_ack
);

  assign o_init_done = '0;
  assign o_space_ok = '0;
  assign o_grant_valid = '0;
  assign o_grant = '0;
  assign o_barrier_ack = '0;

endmodule

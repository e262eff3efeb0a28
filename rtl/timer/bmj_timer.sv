// Placeholder for bmj_timer with its final ports
module bmj_timer
  import bmj_pkg::*;
#(
    parameter int N_CONN = 8192
) (
    input logic i_clk,
    input logic i_rst_n,
    output logic o_init_done,
    input logic [63:0] i_time_ns,
    output logic [TICK_W-1:0] o_now_us,
    input logic i_cmd_valid,
    input tmr_cmd_t i_cmd,
    output logic o_space_ok,
    output logic o_exp_valid,
    input logic i_exp_ready,
    output tmr_event_t o_exp,
    input logic i_barrier_valid,
    input barrier_req_t i_barrier,
    output logic o_barrier_ack
);

  assign o_init_done = '0;
  assign o_now_us = '0;
  assign o_space_ok = '0;
  assign o_exp_valid = '0;
  assign o_exp = '0;
  assign o_barrier_ack = '0;

endmodule

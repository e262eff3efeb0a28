// Placeholder for bmj_conn with its final ports
module bmj_conn
  import bmj_pkg::*;
#(
    parameter int N_CONN = 8192
) (
    input logic i_clk,
    input logic i_rst_n,
    output logic o_init_done,
    input logic i_host_valid,
    output logic o_host_ready,
    input host_event_t i_host_event,
    output logic o_ev_valid,
    input logic i_ev_ready,
    output host_event_t o_ev,
    input logic i_ins_valid,
    input lookup_cmd_t i_ins_cmd,
    input logic i_release_valid,
    input release_t i_release,
    output logic o_lookup_valid,
    input logic i_lookup_ready,
    output lookup_cmd_t o_lookup_cmd,
    input logic i_lookup_resp_valid,
    input lookup_resp_t i_lookup_resp,
    output logic o_barrier_valid,
    output barrier_req_t o_barrier,
    input barrier_t i_barrier_ack,
    output logic o_cpl_valid,
    input logic i_cpl_ready,
    output cpl_req_t o_cpl
);

  assign o_init_done = '0;
  assign o_host_ready = '0;
  assign o_ev_valid = '0;
  assign o_ev = '0;
  assign o_lookup_valid = '0;
  assign o_lookup_cmd = '0;
  assign o_barrier_valid = '0;
  assign o_barrier = '0;
  assign o_cpl_valid = '0;
  assign o_cpl = '0;

endmodule

// Placeholder for bmj_lookup with its final ports
module bmj_lookup
  import bmj_pkg::*;
#(
    parameter int N_CONN = 8192,
    parameter int N_LISTEN = 64
) (
    input logic i_clk,
    input logic i_rst_n,
    output logic o_init_done,
    input logic i_seg_valid,
    input rx_seg_t i_seg,
    output logic o_event_valid,
    output rx_event_t o_event,
    input logic i_cmd_valid,
    output logic o_cmd_ready,
    input lookup_cmd_t i_cmd,
    output logic o_resp_valid,
    output lookup_resp_t o_resp
);

  assign o_init_done = '0;
  assign o_event_valid = '0;
  assign o_event = '0;
  assign o_cmd_ready = '0;
  assign o_resp_valid = '0;
  assign o_resp = '0;

endmodule

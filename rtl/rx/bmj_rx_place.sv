// Placeholder for bmj_rx_place with its final ports
module bmj_rx_place
  import bmj_pkg::*;
#(
    parameter int N_CONN = 8192,
    parameter int N_RING = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    output logic o_init_done,
    input logic i_place_valid,
    input place_cmd_t i_place,
    input logic i_rxbuf_valid,
    input rxbuf_post_t i_rxbuf,
    output logic o_space_ok,
    output logic o_wr_valid,
    input logic i_wr_ready,
    output dma_wr_req_t o_wr_req,
    input logic i_wrr_valid,
    input dma_wr_resp_t i_wrr,
    output logic o_free_valid,
    output logic [SLOT_W-1:0] o_free_slot,
    output logic o_cpl_valid,
    input logic i_cpl_ready,
    output cpl_req_t o_cpl,
    input logic i_barrier_valid,
    input barrier_req_t i_barrier,
    output logic o_barrier_ack
);

  assign o_init_done = '0;
  assign o_space_ok = '0;
  assign o_wr_valid = '0;
  assign o_wr_req = '0;
  assign o_free_valid = '0;
  assign o_free_slot = '0;
  assign o_cpl_valid = '0;
  assign o_cpl = '0;
  assign o_barrier_ack = '0;

endmodule

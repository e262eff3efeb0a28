// Placeholder for bmj_rx_parse with its final ports
module bmj_rx_parse
  import bmj_pkg::*;
#(
    parameter int DATA_W = 256,
    localparam int FB_ADDR_W = SLOT_W + $clog2(RX_SLOT_BYTES / (DATA_W / 8))
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,
    input logic i_init_done,
    input stamp_t i_cycle,
    input logic [DATA_W-1:0] i_rx_tdata,
    input logic [DATA_W/8-1:0] i_rx_tkeep,
    input logic i_rx_tlast,
    input logic i_rx_tuser,
    input logic i_rx_tvalid,
    output logic o_rx_tready,
    output logic o_seg_valid,
    output rx_seg_t o_seg,
    output logic o_verdict_valid,
    output logic [SLOT_W-1:0] o_verdict_slot,
    output logic o_verdict_ok,
    output logic o_exc_valid,
    output exc_notice_t o_exc,
    input logic i_place_free_valid,
    input logic [SLOT_W-1:0] i_place_free_slot,
    input logic i_exc_free_valid,
    input logic [SLOT_W-1:0] i_exc_free_slot,
    input logic i_fb_rd_en,
    input logic [FB_ADDR_W-1:0] i_fb_rd_addr,
    output logic [DATA_W-1:0] o_fb_rd_data,
    output logic [N_STATS-1:0] o_stat_inc
);

  assign o_rx_tready = '0;
  assign o_seg_valid = '0;
  assign o_seg = '0;
  assign o_verdict_valid = '0;
  assign o_verdict_slot = '0;
  assign o_verdict_ok = '0;
  assign o_exc_valid = '0;
  assign o_exc = '0;
  assign o_fb_rd_data = '0;
  assign o_stat_inc = '0;

endmodule

// Byte-lane rotation across two consecutive beats
module bmj_dma_align #(
    parameter  int DATA_W = 256,
    localparam int KEEP_W = DATA_W / 8,
    localparam int LANE_W = $clog2(KEEP_W)
) (
    input  logic [DATA_W-1:0] i_cur,
    input  logic [DATA_W-1:0] i_prev,
    input  logic [LANE_W-1:0] i_rot,
    output logic [DATA_W-1:0] o_data
);

  // Output lane l takes window byte l + KEEP_W - rot, where the window is the
  // previous source beat below the current one
  logic [2*DATA_W-1:0] shifted;

  assign shifted = {i_cur, i_prev} << {i_rot, 3'b000};
  assign o_data  = shifted[2*DATA_W-1:DATA_W];

endmodule

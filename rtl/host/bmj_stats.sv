// Placeholder for bmj_stats with its final ports
module bmj_stats
  import bmj_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic [N_STATS-1:0] i_inc,
    input logic [4:0] i_rd_idx,
    output logic [63:0] o_rd_value
);

  assign o_rd_value = '0;

endmodule

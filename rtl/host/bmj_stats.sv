// Global statistics counters
module bmj_stats
  import bmj_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic [N_STATS-1:0] i_inc,
    input logic [4:0] i_rd_idx,
    output logic [63:0] o_rd_value
);

  logic [N_STATS-1:0][63:0] count_r;

  // Counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      for (int i = 0; i < N_STATS; i++) begin
        if (i_inc[i]) begin
          count_r[i] <= count_r[i] + 64'd1;
        end
      end
    end
  end

  // Registered read; indices past the last counter read zero
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rd_value <= '0;
    end else if (int'(i_rd_idx) < N_STATS) begin
      o_rd_value <= count_r[i_rd_idx[$clog2(N_STATS)-1:0]];
    end else begin
      o_rd_value <= '0;
    end
  end

endmodule

// TSval clock in 1,024 us units, extended past the 32-bit microsecond count
module bmj_ts_clock
  import bmj_pkg::*;
#(
    parameter int TICK_SHIFT = 10
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [TICK_W-1:0] i_now_us,
    output logic [31:0] o_ts_clock
);

  logic [TICK_SHIFT-1:0] high_r;
  logic now_top_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      high_r <= '0;
      now_top_r <= 1'b0;
    end else begin
      now_top_r <= i_now_us[TICK_W-1];
      if (now_top_r && !i_now_us[TICK_W-1]) begin
        high_r <= high_r + 1'b1;
      end
    end
  end

  // Starting at 1 rather than 0, because an echoed TSecr of 0 gives no RTT
  // sample, and RTO would stay at its initial second for the first 1,024 us
  assign o_ts_clock = {high_r, i_now_us[TICK_W-1:TICK_SHIFT]} + 32'd1;

endmodule

// DCTCP alpha beside the compute pipeline
//
// Once per observation window we take the marked fraction F = CE bytes / bytes
// from a restoring divider (17 quotient bits, one subtract per stage) and
// return alpha' = alpha - alpha/16 + F/16 in Q16, saturated below 1.
module bmj_cc_dctcp (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input logic [15:0] i_alpha,
    input logic [31:0] i_ce_bytes,
    input logic [31:0] i_total_bytes,
    output logic o_valid,
    output logic [15:0] o_alpha
);

  localparam int LATENCY = 19;
  localparam int QUOTIENT_W = 17;

  logic [LATENCY-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
    end
  end

  assign o_valid = valid_r[LATENCY-1];

  // Marked fraction: (ce << 16) / total
  logic [31:0] remainder_r[QUOTIENT_W+1];
  logic [QUOTIENT_W-1:0] quotient_r[QUOTIENT_W+1];
  logic [31:0] divisor_r[QUOTIENT_W+1];
  logic [QUOTIENT_W-1:0] low_r[QUOTIENT_W+1];
  logic none_r[QUOTIENT_W+1];
  logic [15:0] alpha_r[QUOTIENT_W+1];

  always_ff @(posedge i_clk) begin
    remainder_r[0] <= {1'b0, i_ce_bytes[31:1]};
    quotient_r[0] <= '0;
    divisor_r[0] <= i_total_bytes;
    low_r[0] <= {i_ce_bytes[0], 16'd0};
    none_r[0] <= i_total_bytes == '0 || i_ce_bytes > i_total_bytes;
    alpha_r[0] <= i_alpha;
  end

  for (genvar bit_index = 0; bit_index < QUOTIENT_W; bit_index++) begin : g_divide
    logic [32:0] shifted;
    logic [32:0] difference;

    assign shifted = {remainder_r[bit_index], low_r[bit_index][QUOTIENT_W-1]};
    assign difference = shifted - {1'b0, divisor_r[bit_index]};

    always_ff @(posedge i_clk) begin
      if (!difference[32]) begin
        remainder_r[bit_index+1] <= difference[31:0];
        quotient_r[bit_index+1]  <= {quotient_r[bit_index][QUOTIENT_W-2:0], 1'b1};
      end else begin
        remainder_r[bit_index+1] <= shifted[31:0];
        quotient_r[bit_index+1]  <= {quotient_r[bit_index][QUOTIENT_W-2:0], 1'b0};
      end
      divisor_r[bit_index+1] <= divisor_r[bit_index];
      low_r[bit_index+1] <= {low_r[bit_index][QUOTIENT_W-2:0], 1'b0};
      none_r[bit_index+1] <= none_r[bit_index];
      alpha_r[bit_index+1] <= alpha_r[bit_index];
    end
  end

  // EWMA with g = 1/16
  logic [16:0] fraction;
  logic [16:0] alpha_sum;

  assign fraction = none_r[QUOTIENT_W] ? 17'd0 : quotient_r[QUOTIENT_W];
  assign alpha_sum = {1'b0, alpha_r[QUOTIENT_W]} - {5'd0, alpha_r[QUOTIENT_W][15:4]} +
      {4'd0, fraction[16:4]};

  always_ff @(posedge i_clk) begin
    o_alpha <= alpha_sum[16] ? 16'hFFFF : alpha_sum[15:0];
  end

`ifndef SYNTHESIS
  a_fraction_at_most_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[LATENCY-2] |-> fraction <= 17'h10000);
`endif

endmodule

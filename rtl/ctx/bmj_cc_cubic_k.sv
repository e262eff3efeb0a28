// CUBIC K and W_max beside the compute pipeline
//
// At a congestion event we take W_max (with fast convergence), then
// K = cbrt((W_max - ssthresh) / (C * MSS)) in ticks of 1,024 us. We write it as
// b * (a * b^2)^(-1/3) with a = C * MSS and b = W_max - ssthresh, so only an
// inverse cube root is needed: a table seed and two Newton steps on a
// normalized mantissa, one 16x16 multiply per stage.
module bmj_cc_cubic_k (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input logic [31:0] i_wmax_raw,
    input logic i_fast_conv,
    input logic [31:0] i_ssthresh,
    input logic [15:0] i_mss,
    output logic o_valid,
    output logic [31:0] o_wmax,
    output logic [15:0] o_k
);

  localparam int LATENCY = 19;
  localparam int NEWTON_STEPS = 2;
  // Fast convergence keeps the RFC's 0.85 in Q16, because W_max - ssthresh
  // magnifies any error of it several times in K
  localparam logic [15:0] FAST_CONV_Q16 = 16'd55706;
  // C = 0.4 per s^3, taken per (1,024 ticks)^3 because a tick is 1.024 ms
  localparam logic [15:0] C_TICKS_Q16 = 16'd30223;
  localparam logic [15:0] FOUR_THIRDS_Q15 = 16'd43691;
  localparam logic [15:0] ONE_THIRD_Q16 = 16'd21845;
  localparam int STAGES_PER_STEP = 4;

  function automatic logic [5:0] leading_zeros(input logic [31:0] value);
    for (int i = 31; i >= 0; i--) begin
      if (value[i]) return 6'(31 - i);
    end
    return 6'd32;
  endfunction

  logic [LATENCY-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
    end
  end

  assign o_valid = valid_r[LATENCY-1];

  // Fast convergence products and C * MSS
  logic [31:0] s1_wmax_raw_r;
  logic s1_fast_conv_r;
  logic [31:0] s1_ssthresh_r;
  logic [31:0] s1_high_r;
  logic [31:0] s1_low_r;
  logic [31:0] s1_cmss_r;

  always_ff @(posedge i_clk) begin
    s1_wmax_raw_r <= i_wmax_raw;
    s1_fast_conv_r <= i_fast_conv;
    s1_ssthresh_r <= i_ssthresh;
    s1_high_r <= i_wmax_raw[31:16] * FAST_CONV_Q16;
    s1_low_r <= i_wmax_raw[15:0] * FAST_CONV_Q16;
    s1_cmss_r <= i_mss * C_TICKS_Q16;
  end

  // W_max
  logic [47:0] fast_conv_sum;
  logic [31:0] s2_wmax_r;
  logic [31:0] s2_ssthresh_r;
  logic [31:0] s2_cmss_r;

  assign fast_conv_sum = {s1_high_r, 16'd0} + {16'd0, s1_low_r};

  always_ff @(posedge i_clk) begin
    s2_wmax_r <= s1_fast_conv_r ? fast_conv_sum[47:16] : s1_wmax_raw_r;
    s2_ssthresh_r <= s1_ssthresh_r;
    s2_cmss_r <= s1_cmss_r;
  end

  // Distance to W_max
  logic [31:0] s3_wmax_r;
  logic [31:0] s3_diff_r;
  logic [31:0] s3_cmss_r;

  always_ff @(posedge i_clk) begin
    s3_wmax_r <= s2_wmax_r;
    s3_diff_r <= (s2_wmax_r > s2_ssthresh_r) ? s2_wmax_r - s2_ssthresh_r : 32'd0;
    s3_cmss_r <= s2_cmss_r;
  end

  // Normalize a and b
  logic [ 5:0] diff_zeros;
  logic [ 5:0] cmss_zeros;
  logic [31:0] diff_shifted;
  logic [31:0] cmss_shifted;

  assign diff_zeros   = leading_zeros(s3_diff_r);
  assign cmss_zeros   = leading_zeros(s3_cmss_r);
  assign diff_shifted = s3_diff_r << diff_zeros[4:0];
  assign cmss_shifted = s3_cmss_r << cmss_zeros[4:0];

  logic [31:0] s4_wmax_r;
  logic s4_zero_r;
  logic [15:0] s4_b_r;
  logic [15:0] s4_a_r;
  logic [5:0] s4_b_zeros_r;
  logic [5:0] s4_a_zeros_r;

  always_ff @(posedge i_clk) begin
    s4_wmax_r <= s3_wmax_r;
    s4_zero_r <= s3_diff_r == '0 || s3_cmss_r == '0;
    s4_b_r <= diff_shifted[31:16];
    s4_a_r <= cmss_shifted[31:16];
    s4_b_zeros_r <= diff_zeros;
    s4_a_zeros_r <= cmss_zeros;
  end

  // b^2, then a * b^2
  logic [31:0] b_squared;
  logic [31:0] s5_wmax_r;
  logic s5_zero_r;
  logic [15:0] s5_b_r;
  logic [15:0] s5_a_r;
  logic [15:0] s5_b_squared_r;
  logic [5:0] s5_b_zeros_r;
  logic [5:0] s5_a_zeros_r;

  assign b_squared = s4_b_r * s4_b_r;

  always_ff @(posedge i_clk) begin
    s5_wmax_r <= s4_wmax_r;
    s5_zero_r <= s4_zero_r;
    s5_b_r <= s4_b_r;
    s5_a_r <= s4_a_r;
    s5_b_squared_r <= b_squared[31:16];
    s5_b_zeros_r <= s4_b_zeros_r;
    s5_a_zeros_r <= s4_a_zeros_r;
  end

  logic [31:0] s6_wmax_r;
  logic s6_zero_r;
  logic [15:0] s6_b_r;
  logic [31:0] s6_product_r;
  logic [5:0] s6_b_zeros_r;
  logic [5:0] s6_a_zeros_r;

  always_ff @(posedge i_clk) begin
    s6_wmax_r <= s5_wmax_r;
    s6_zero_r <= s5_zero_r;
    s6_b_r <= s5_b_r;
    s6_product_r <= s5_a_r * s5_b_squared_r;
    s6_b_zeros_r <= s5_b_zeros_r;
    s6_a_zeros_r <= s5_a_zeros_r;
  end

  // Exponent of a * b^2 as 2^exponent times [1, 2), offset by 3 to stay positive
  logic [1:0] product_zeros;
  logic [31:0] s7_wmax_r;
  logic s7_zero_r;
  logic [15:0] s7_b_r;
  logic [31:0] s7_mantissa_r;
  logic [5:0] s7_b_zeros_r;
  logic [7:0] s7_exponent_r;

  assign product_zeros = s6_product_r[31] ? 2'd0 : (s6_product_r[30] ? 2'd1 : 2'd2);

  always_ff @(posedge i_clk) begin
    s7_wmax_r <= s6_wmax_r;
    s7_zero_r <= s6_zero_r;
    s7_b_r <= s6_b_r;
    s7_mantissa_r <= s6_product_r << product_zeros;
    s7_b_zeros_r <= s6_b_zeros_r;
    s7_exponent_r <= 8'd82 - {2'd0, s6_a_zeros_r} - {1'b0, s6_b_zeros_r, 1'b0} -
        {6'd0, product_zeros};
  end

  // Split the exponent into 3q + r and fold r into a mantissa in [1, 8)
  logic [15:0] exponent_scaled;
  logic [ 7:0] exponent_third;
  logic [ 7:0] exponent_rest;
  logic [ 4:0] mantissa_shift;

  // exponent * 171 / 512 is exactly exponent / 3 for exponents below 90
  assign exponent_scaled = s7_exponent_r * 8'd171;
  assign exponent_third  = {1'b0, exponent_scaled[15:9]};
  assign exponent_rest   = s7_exponent_r - exponent_third * 2'd3;
  assign mantissa_shift  = 5'd18 - exponent_rest[4:0];

  logic [31:0] s8_wmax_r;
  logic s8_zero_r;
  logic [15:0] s8_b_r;
  logic [15:0] s8_m_r;
  logic [5:0] s8_b_zeros_r;
  logic [7:0] s8_third_r;

  always_ff @(posedge i_clk) begin
    s8_wmax_r <= s7_wmax_r;
    s8_zero_r <= s7_zero_r;
    s8_b_r <= s7_b_r;
    s8_m_r <= 16'(s7_mantissa_r >> mantissa_shift);
    s8_b_zeros_r <= s7_b_zeros_r;
    s8_third_r <= exponent_third;
  end

  // Table seed and m / 3
  logic [15:0] seed;
  logic [31:0] m_third_product;

  bmj_cc_cbrt_table u_table (
      .i_index(s8_m_r[15:10]),
      .o_seed (seed)
  );

  assign m_third_product = s8_m_r * ONE_THIRD_Q16;

  logic [31:0] wmax_r[NEWTON_STEPS*STAGES_PER_STEP+1];
  logic zero_r[NEWTON_STEPS*STAGES_PER_STEP+1];
  logic [15:0] b_r[NEWTON_STEPS*STAGES_PER_STEP+1];
  logic [5:0] b_zeros_r[NEWTON_STEPS*STAGES_PER_STEP+1];
  logic [7:0] third_r[NEWTON_STEPS*STAGES_PER_STEP+1];
  logic [15:0] m_third_r[NEWTON_STEPS*STAGES_PER_STEP+1];

  always_ff @(posedge i_clk) begin
    wmax_r[0] <= s8_wmax_r;
    zero_r[0] <= s8_zero_r;
    b_r[0] <= s8_b_r;
    b_zeros_r[0] <= s8_b_zeros_r;
    third_r[0] <= s8_third_r;
    m_third_r[0] <= m_third_product[31:16];
    for (int i = 1; i <= NEWTON_STEPS * STAGES_PER_STEP; i++) begin
      wmax_r[i] <= wmax_r[i-1];
      zero_r[i] <= zero_r[i-1];
      b_r[i] <= b_r[i-1];
      b_zeros_r[i] <= b_zeros_r[i-1];
      third_r[i] <= third_r[i-1];
      m_third_r[i] <= m_third_r[i-1];
    end
  end

  // Newton steps on y = m^(-1/3): y' = 4y/3 - (m/3) y^4
  logic [15:0] y_r[NEWTON_STEPS+1];
  logic [15:0] y_squared_r[NEWTON_STEPS];
  logic [15:0] y_four_thirds_r[NEWTON_STEPS][3];
  logic [15:0] y_fourth_r[NEWTON_STEPS];
  logic [16:0] correction_r[NEWTON_STEPS];

  always_ff @(posedge i_clk) begin
    y_r[0] <= seed;
  end

  for (genvar step = 0; step < NEWTON_STEPS; step++) begin : g_newton
    logic [31:0] square;
    logic [31:0] scaled;
    logic [31:0] fourth;
    logic [31:0] correction;

    assign square = y_r[step] * y_r[step];
    assign scaled = y_r[step] * FOUR_THIRDS_Q15;
    assign fourth = y_squared_r[step] * y_squared_r[step];
    assign correction = m_third_r[step*STAGES_PER_STEP+2] * y_fourth_r[step];

    always_ff @(posedge i_clk) begin
      y_squared_r[step] <= square[30:15];
      y_four_thirds_r[step][0] <= scaled[30:15];
      y_fourth_r[step] <= fourth[30:15];
      y_four_thirds_r[step][1] <= y_four_thirds_r[step][0];
      correction_r[step] <= correction[29:13];
      y_four_thirds_r[step][2] <= y_four_thirds_r[step][1];
      if ({1'b0, y_four_thirds_r[step][2]} <= correction_r[step]) begin
        y_r[step+1] <= 16'd0;
      end else begin
        y_r[step+1] <= y_four_thirds_r[step][2] - correction_r[step][15:0];
      end
    end
  end

  // K = b * y, scaled by 2^(11 - b_zeros - q) into ticks
  localparam int LAST = NEWTON_STEPS * STAGES_PER_STEP;

  logic [31:0] f1_wmax_r;
  logic f1_zero_r;
  logic [31:0] f1_product_r;
  logic signed [8:0] f1_shift_r;

  always_ff @(posedge i_clk) begin
    f1_wmax_r <= wmax_r[LAST];
    f1_zero_r <= zero_r[LAST];
    f1_product_r <= b_r[LAST] * y_r[NEWTON_STEPS];
    f1_shift_r <= 9'sd12 - $signed({3'd0, b_zeros_r[LAST]}) - $signed({1'b0, third_r[LAST]});
  end

  logic [63:0] k_wide;

  always_comb begin
    if (f1_shift_r >= 0) begin
      k_wide = {32'd0, f1_product_r} << f1_shift_r[5:0];
    end else begin
      k_wide = {32'd0, f1_product_r} >> (-f1_shift_r);
    end
  end

  always_ff @(posedge i_clk) begin
    o_wmax <= f1_wmax_r;
    if (f1_zero_r) begin
      o_k <= '0;
    end else if (k_wide[63:16] != '0) begin
      o_k <= '1;
    end else begin
      o_k <= k_wide[15:0];
    end
  end

`ifndef SYNTHESIS
  a_mantissa_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (valid_r[7] && !s8_zero_r) |-> s8_m_r[15:13] != '0);
`endif

endmodule

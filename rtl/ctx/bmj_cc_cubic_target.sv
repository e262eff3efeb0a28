// CUBIC window targets beside the compute pipeline
//
// For tick t of the epoch we evaluate W_cubic(t) and W_cubic(t + RTT) with
// C * (t - K)^3 taken as ((t - K)^2 * |t - K|) * C * MSS, one 16x16 multiply per
// stage. The target is W_cubic(t + RTT) held within [cwnd, 1.5 cwnd], and we
// return the bytes to be acknowledged per MSS of growth, cwnd * MSS / (target -
// cwnd), from a restoring divider of one subtract per stage.
module bmj_cc_cubic_target (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input logic [15:0] i_tick,
    input logic [23:0] i_srtt_us8,
    input logic [15:0] i_k,
    input logic [31:0] i_wmax,
    input logic [31:0] i_cwnd,
    input logic [15:0] i_mss,
    output logic o_valid,
    output logic [31:0] o_wnow,
    output logic [31:0] o_cnt
);

  localparam int LATENCY = 45;
  localparam int LANES = 2;
  // C = 0.4 per s^3, taken per (1,024 ticks)^3 because a tick is 1.024 ms
  localparam logic [15:0] C_TICKS_Q16 = 16'd30223;
  localparam int QUOTIENT_W = 32;
  localparam logic [14:0] DISTANCE_MAX = 15'h7FFF;

  logic [LATENCY-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
    end
  end

  assign o_valid = valid_r[LATENCY-1];

  // Operands carried to the window stage
  localparam int CARRY = 8;

  logic [31:0] wmax_r[CARRY];
  logic [31:0] cwnd_r[CARRY];
  logic [15:0] mss_r [CARRY];

  always_ff @(posedge i_clk) begin
    wmax_r[0] <= i_wmax;
    cwnd_r[0] <= i_cwnd;
    mss_r[0]  <= i_mss;
    for (int i = 1; i < CARRY; i++) begin
      wmax_r[i] <= wmax_r[i-1];
      cwnd_r[i] <= cwnd_r[i-1];
      mss_r[i]  <= mss_r[i-1];
    end
  end

  // Tick of each lane: now and one RTT ahead
  logic [16:0] t1_tick_r[LANES];
  logic [15:0] t1_k_r;

  always_ff @(posedge i_clk) begin
    t1_tick_r[0] <= {1'b0, i_tick};
    t1_tick_r[1] <= {1'b0, i_tick} + {6'd0, i_srtt_us8[23:13]};
    t1_k_r <= i_k;
  end

  // Per-lane cube in bytes
  logic [30:0] lane_bytes[LANES];
  logic lane_negative[LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic signed [17:0] t2_distance_r;
    logic t3_negative_r;
    logic [14:0] t3_magnitude_r;
    logic t4_negative_r;
    logic [14:0] t4_magnitude_r;
    logic [15:0] t4_square_r;
    logic t5_negative_r;
    logic [15:0] t5_cube_r;
    logic t6_negative_r;
    logic [31:0] t6_scaled_r;
    logic t7_negative_r;
    logic [31:0] t7_high_r;
    logic [31:0] t7_low_r;
    logic [17:0] magnitude;
    logic [29:0] square;
    logic [30:0] cube;
    logic [47:0] bytes_sum;

    always_ff @(posedge i_clk) begin
      t2_distance_r <= $signed({1'b0, t1_tick_r[lane]}) - $signed({2'b0, t1_k_r});
    end

    assign magnitude = t2_distance_r[17] ? 18'(-t2_distance_r) : 18'(t2_distance_r);

    always_ff @(posedge i_clk) begin
      t3_negative_r  <= t2_distance_r[17];
      t3_magnitude_r <= (magnitude > {3'd0, DISTANCE_MAX}) ? DISTANCE_MAX : magnitude[14:0];
    end

    assign square = t3_magnitude_r * t3_magnitude_r;

    always_ff @(posedge i_clk) begin
      t4_negative_r  <= t3_negative_r;
      t4_magnitude_r <= t3_magnitude_r;
      t4_square_r    <= square[29:14];
    end

    assign cube = t4_square_r * t4_magnitude_r;

    always_ff @(posedge i_clk) begin
      t5_negative_r <= t4_negative_r;
      t5_cube_r <= cube[30:15];
    end

    always_ff @(posedge i_clk) begin
      t6_negative_r <= t5_negative_r;
      t6_scaled_r   <= t5_cube_r * C_TICKS_Q16;
    end

    always_ff @(posedge i_clk) begin
      t7_negative_r <= t6_negative_r;
      t7_high_r <= t6_scaled_r[31:16] * mss_r[5];
      t7_low_r <= t6_scaled_r[15:0] * mss_r[5];
    end

    assign bytes_sum = {t7_high_r, 16'd0} + {16'd0, t7_low_r};

    always_ff @(posedge i_clk) begin
      lane_negative[lane] <= t7_negative_r;
      lane_bytes[lane] <= bytes_sum[47:17];
    end
  end

  // W_cubic of both lanes, 1.5 cwnd and cwnd * MSS
  logic [32:0] window_sum[LANES];
  logic [31:0] t9_window_r[LANES];
  logic [32:0] t9_cwnd_max_r;
  logic [31:0] t9_cwnd_r;
  logic [31:0] t9_mss_high_r;
  logic [31:0] t9_mss_low_r;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_window
    assign window_sum[lane] = lane_negative[lane] ?
        {1'b0, wmax_r[7]} - {2'd0, lane_bytes[lane]} : {1'b0, wmax_r[7]} + {2'd0, lane_bytes[lane]};

    always_ff @(posedge i_clk) begin
      if (lane_negative[lane] && window_sum[lane][32]) begin
        t9_window_r[lane] <= '0;
      end else if (!lane_negative[lane] && window_sum[lane][32]) begin
        t9_window_r[lane] <= '1;
      end else begin
        t9_window_r[lane] <= window_sum[lane][31:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    t9_cwnd_max_r <= {1'b0, cwnd_r[7]} + {2'd0, cwnd_r[7][31:1]};
    t9_cwnd_r <= cwnd_r[7];
    t9_mss_high_r <= cwnd_r[7][31:16] * mss_r[7];
    t9_mss_low_r <= cwnd_r[7][15:0] * mss_r[7];
  end

  // Target within [cwnd, 1.5 cwnd] and the dividend
  logic [31:0] cwnd_max;
  logic [31:0] t10_target_r;
  logic [31:0] t10_cwnd_r;
  logic [31:0] t10_wnow_r;
  logic [47:0] t10_dividend_r;

  assign cwnd_max = t9_cwnd_max_r[32] ? '1 : t9_cwnd_max_r[31:0];

  always_ff @(posedge i_clk) begin
    if (t9_window_r[1] < t9_cwnd_r) begin
      t10_target_r <= t9_cwnd_r;
    end else if (t9_window_r[1] > cwnd_max) begin
      t10_target_r <= cwnd_max;
    end else begin
      t10_target_r <= t9_window_r[1];
    end
    t10_cwnd_r <= t9_cwnd_r;
    t10_wnow_r <= t9_window_r[0];
    t10_dividend_r <= {t9_mss_high_r, 16'd0} + {16'd0, t9_mss_low_r};
  end

  // Divisor, then the case of no growth
  logic t11_grow_r;
  logic [31:0] t11_divisor_r;
  logic [47:0] t11_dividend_r;
  logic [31:0] t11_wnow_r;

  always_ff @(posedge i_clk) begin
    t11_grow_r <= t10_target_r > t10_cwnd_r;
    t11_divisor_r <= t10_target_r - t10_cwnd_r;
    t11_dividend_r <= t10_dividend_r;
    t11_wnow_r <= t10_wnow_r;
  end

  logic t12_none_r;
  logic [31:0] t12_divisor_r;
  logic [47:0] t12_dividend_r;
  logic [31:0] t12_wnow_r;

  always_ff @(posedge i_clk) begin
    t12_none_r <= !t11_grow_r || {16'd0, t11_dividend_r[47:32]} >= t11_divisor_r;
    t12_divisor_r <= t11_divisor_r;
    t12_dividend_r <= t11_dividend_r;
    t12_wnow_r <= t11_wnow_r;
  end

  // Restoring division, one quotient bit per stage
  logic [31:0] remainder_r[QUOTIENT_W+1];
  logic [31:0] quotient_r[QUOTIENT_W+1];
  logic [31:0] divisor_r[QUOTIENT_W+1];
  logic [31:0] low_r[QUOTIENT_W+1];
  logic none_r[QUOTIENT_W+1];
  logic [31:0] wnow_r[QUOTIENT_W+1];

  always_comb begin
    remainder_r[0] = {16'd0, t12_dividend_r[47:32]};
    quotient_r[0] = '0;
    divisor_r[0] = t12_divisor_r;
    low_r[0] = t12_dividend_r[31:0];
    none_r[0] = t12_none_r;
    wnow_r[0] = t12_wnow_r;
  end

  for (genvar bit_index = 0; bit_index < QUOTIENT_W; bit_index++) begin : g_divide
    logic [32:0] shifted;
    logic [32:0] difference;

    assign shifted = {remainder_r[bit_index], low_r[bit_index][31]};
    assign difference = shifted - {1'b0, divisor_r[bit_index]};

    always_ff @(posedge i_clk) begin
      if (!difference[32]) begin
        remainder_r[bit_index+1] <= difference[31:0];
        quotient_r[bit_index+1]  <= {quotient_r[bit_index][30:0], 1'b1};
      end else begin
        remainder_r[bit_index+1] <= shifted[31:0];
        quotient_r[bit_index+1]  <= {quotient_r[bit_index][30:0], 1'b0};
      end
      divisor_r[bit_index+1] <= divisor_r[bit_index];
      low_r[bit_index+1] <= {low_r[bit_index][30:0], 1'b0};
      none_r[bit_index+1] <= none_r[bit_index];
      wnow_r[bit_index+1] <= wnow_r[bit_index];
    end
  end

  always_ff @(posedge i_clk) begin
    o_wnow <= wnow_r[QUOTIENT_W];
    o_cnt  <= none_r[QUOTIENT_W] ? '1 : quotient_r[QUOTIENT_W];
  end

`ifndef SYNTHESIS
  a_divisor_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (valid_r[11] && !t12_none_r) |-> t12_divisor_r != '0);
`endif

endmodule

// Congestion control and retransmission timeout for one event in X2
//
// The receive compute classifies the event in X1 (new ACK, duplicate ACK,
// recovery entry and exit, timeout, RTT sample) and hands the registered
// decision here in X2. We update the congestion bank with NewReno and
// appropriate byte counting, and run the RFC 6298 estimator in fixed point
// (srtt in 1/8 us, rttvar in 1/4 us) with shifts only. CUBIC and DCTCP
// connections currently run NewReno too.
module bmj_cc
  import bmj_pkg::*;
#(
    localparam int RTT_W = 20
) (
    input cfg_t i_cfg,
    input cong_t i_cong,
    input logic [15:0] i_mss,
    // CUBIC and DCTCP are not built yet, so every algorithm runs NewReno
    /* verilator lint_off UNUSEDSIGNAL */
    input cc_algo_e i_algo,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_init,
    input logic i_ack_new,
    input logic [31:0] i_acked,
    input logic i_dup_inflate,
    input logic i_recovery_enter,
    input logic i_partial_ack,
    input logic i_full_ack,
    input logic i_timeout,
    input logic [31:0] i_flight,
    input logic i_rtt_valid,
    input logic [RTT_W-1:0] i_rtt_us,
    output cong_t o_cong,
    output logic o_changed
);

  localparam int RTO_W = 24;
  localparam logic [RTO_W-1:0] RTO_INIT_US = 24'd1_000_000;
  localparam logic [RTO_W-1:0] CLOCK_GRANULE_US = 24'd1024;
  localparam int INIT_WINDOW_SEGS = 10;
  localparam int ABC_LIMIT_SEGS = 2;

  logic [31:0] mss;
  logic [31:0] init_cwnd;
  logic [31:0] half_flight;
  logic [31:0] loss_ssthresh;
  logic [31:0] slow_start_inc;
  logic [32:0] bytes_total;
  logic in_slow_start;

  logic [RTO_W-1:0] srtt;
  logic [RTO_W:0] rtt_error;
  logic [RTO_W-1:0] rtt_error_abs;
  logic [RTO_W-1:0] srtt8_nxt;
  logic [RTO_W-1:0] rttvar4_nxt;
  logic [RTO_W:0] rto_raw;
  logic [RTO_W-1:0] rto_backoff;
  logic [RTO_W-1:0] rto_nxt;

  // Windows
  assign mss = {16'd0, i_mss};
  assign init_cwnd = mss * INIT_WINDOW_SEGS;
  assign half_flight = {1'b0, i_flight[31:1]};
  assign loss_ssthresh = (half_flight > (mss << 1)) ? half_flight : (mss << 1);
  assign slow_start_inc = (i_acked > mss * ABC_LIMIT_SEGS) ? mss * ABC_LIMIT_SEGS : i_acked;
  assign bytes_total = {1'b0, i_cong.bytes_acked} + {1'b0, i_acked};
  assign in_slow_start = i_cong.cwnd < i_cong.ssthresh;

  // RTT estimator
  assign srtt = {3'd0, i_cong.srtt_us8[RTO_W-1:3]};
  assign rtt_error = {{(RTO_W - RTT_W + 1) {1'b0}}, i_rtt_us} - {1'b0, srtt};
  assign rtt_error_abs = rtt_error[RTO_W] ? -rtt_error[RTO_W-1:0] : rtt_error[RTO_W-1:0];

  always_comb begin
    if (!i_cong.rtt_valid) begin
      srtt8_nxt   = {1'b0, i_rtt_us, 3'd0};
      rttvar4_nxt = {3'd0, i_rtt_us, 1'b0};
    end else begin
      srtt8_nxt   = i_cong.srtt_us8 + rtt_error[RTO_W-1:0];
      rttvar4_nxt = i_cong.rttvar_us4 - (i_cong.rttvar_us4 >> 2) + rtt_error_abs;
    end
  end

  assign rto_raw = {4'd0, srtt8_nxt[RTO_W-1:3]} +
      {1'b0, (rttvar4_nxt > CLOCK_GRANULE_US) ? rttvar4_nxt : CLOCK_GRANULE_US};
  assign rto_backoff = (i_cong.rto_us >= (i_cfg.rto_max_us >> 1)) ? i_cfg.rto_max_us :
      (i_cong.rto_us << 1);

  function automatic logic [RTO_W-1:0] rto_clamp(
      input logic [RTO_W:0] value, input logic [RTO_W-1:0] low, input logic [RTO_W-1:0] high);
    if (value > {1'b0, high}) return high;
    if (value < {1'b0, low}) return low;
    return value[RTO_W-1:0];
  endfunction

  assign rto_nxt = rto_clamp(rto_raw, i_cfg.rto_min_us, i_cfg.rto_max_us);

  // Bank update
  always_comb begin
    o_cong = i_cong;

    if (i_init) begin
      o_cong = '0;
      o_cong.cwnd = init_cwnd;
      o_cong.ssthresh = 32'hFFFF_FFFF;
      o_cong.rto_us = rto_clamp({1'b0, RTO_INIT_US}, i_cfg.rto_min_us, i_cfg.rto_max_us);
    end else if (i_timeout) begin
      o_cong.ssthresh = loss_ssthresh;
      o_cong.cwnd = mss;
      o_cong.bytes_acked = '0;
      o_cong.rto_us = rto_backoff;
    end else begin
      if (i_recovery_enter) begin
        o_cong.ssthresh = loss_ssthresh;
        o_cong.cwnd = loss_ssthresh + mss * 3;
        o_cong.bytes_acked = '0;
      end else if (i_dup_inflate) begin
        o_cong.cwnd = i_cong.cwnd + mss;
      end else if (i_full_ack) begin
        o_cong.cwnd = i_cong.ssthresh;
        o_cong.bytes_acked = '0;
      end else if (i_partial_ack) begin
        if (i_acked >= i_cong.cwnd) begin
          o_cong.cwnd = mss;
        end else if (i_acked >= mss) begin
          o_cong.cwnd = i_cong.cwnd - i_acked + mss;
        end else begin
          o_cong.cwnd = i_cong.cwnd - i_acked;
        end
      end else if (i_ack_new) begin
        if (in_slow_start) begin
          o_cong.cwnd = i_cong.cwnd + slow_start_inc;
        end else if (bytes_total >= {1'b0, i_cong.cwnd}) begin
          o_cong.cwnd = i_cong.cwnd + mss;
          o_cong.bytes_acked = bytes_total[31:0] - i_cong.cwnd;
        end else begin
          o_cong.bytes_acked = bytes_total[31:0];
        end
      end

      if (i_rtt_valid) begin
        o_cong.srtt_us8 = srtt8_nxt;
        o_cong.rttvar_us4 = rttvar4_nxt;
        o_cong.rto_us = rto_nxt;
        o_cong.rtt_valid = 1'b1;
      end
    end
  end

  assign o_changed = i_init || i_timeout || i_recovery_enter || i_dup_inflate || i_full_ack ||
      i_partial_ack || i_ack_new || i_rtt_valid;

endmodule

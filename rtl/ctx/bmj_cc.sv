// Congestion control and retransmission timeout for one event in X2
//
// The receive compute classifies the event in X1 and hands the registered
// decision here in X2. We run the RFC 6298 estimator with shifts only, and
// NewReno with byte counting, CUBIC or DCTCP on the congestion bank. Anything
// that needs a multiply chain or a divide (CUBIC K and targets, DCTCP alpha) is
// raised as a request flag in the bank write, computed by bmj_cc_side, and
// applied here when its result comes back with a later event. The DCTCP cut
// comes formed from X1, so it holds from the next event on.
module bmj_cc
  import bmj_pkg::*;
  import bmj_ctx_pkg::*;
  import bmj_cc_pkg::*;
#(
    localparam int RTT_W = 20
) (
    input cfg_t i_cfg,
    input cong_t i_cong,
    input logic [15:0] i_mss,
    input cc_algo_e i_algo,
    input logic i_init,
    input logic i_ack_new,
    input logic [31:0] i_acked,
    input logic i_dup_inflate,
    input logic i_recovery_enter,
    input logic i_sack_recovery = 1'b0,
    input logic i_partial_ack,
    input logic i_full_ack,
    input logic i_timeout,
    input logic i_rto_record = 1'b0,
    input logic i_rto_undo = 1'b0,
    input logic [31:0] i_flight,
    input logic i_rtt_valid,
    input logic [RTT_W-1:0] i_rtt_us,
    // Defaults keep instances that predate CUBIC and DCTCP on NewReno behaviour
    input logic [TICK_W-1:0] i_now_us = '0,
    input logic i_ece = 1'b0,
    input logic [31:0] i_dctcp_window = '0,
    input logic i_result_valid = 1'b0,
    input cc_result_t i_result = '0,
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
  logic [39:0] beta_flight;
  logic [31:0] reduced_flight;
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
  // beta_cubic * flight as a five-term sum (179 = 128 + 32 + 16 + 2 + 1)
  assign beta_flight = {1'b0, i_flight, 7'd0} + {3'd0, i_flight, 5'd0} + {4'd0, i_flight, 4'd0} +
      {7'd0, i_flight, 1'b0} + {8'd0, i_flight};
  assign reduced_flight = (i_algo == CC_CUBIC) ? beta_flight[39:8] : half_flight;
  assign loss_ssthresh = (reduced_flight > (mss << 1)) ? reduced_flight : (mss << 1);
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

  // Spurious RTO undone (RFC 4015): cwnd is the flight after the ACK plus the
  // smaller of the bytes acknowledged and the initial window. The flight
  // before the ACK is the first outcome, so both outcomes and the compare are
  // one sum each, side by side.
  logic [33:0] undo_over;
  logic [33:0] undo_capped;
  logic [31:0] undo_cwnd;
  logic [31:0] pipe_prev;

  assign undo_over = {2'b0, i_acked} - {2'b0, mss[28:0], 3'd0} - {2'b0, mss[30:0], 1'b0};
  assign undo_capped = {2'b0, i_flight} - {2'b0, i_acked} + {2'b0, mss[28:0], 3'd0} +
      {2'b0, mss[30:0], 1'b0};
  assign undo_cwnd = undo_over[33] ? i_flight : undo_capped[31:0];
  assign pipe_prev = (i_flight > i_cong.ssthresh) ? i_flight : i_cong.ssthresh;

  // CUBIC epoch and Reno-friendly estimate
  logic [31:0] now_tick;
  logic epoch_start;
  logic [31:0] epoch_elapsed;
  logic [15:0] elapsed;
  logic [31:0] west_base;
  logic [31:0] est_base;
  logic [32:0] est_total;
  logic [31:0] west_nxt;
  logic [31:0] est_nxt;
  logic reno_friendly;
  logic [32:0] credit_total;
  logic cubic_grow;

  assign now_tick = {{TICK_SHIFT{1'b0}}, i_now_us[TICK_W-1:TICK_SHIFT]};
  assign epoch_start = !i_cong.cubic_epoch_valid;
  assign epoch_elapsed = now_tick - i_cong.cubic_epoch;
  assign elapsed = epoch_start ? 16'd0 :
      ((epoch_elapsed[31:16] != '0) ? 16'hFFFF : epoch_elapsed[15:0]);
  assign west_base = epoch_start ? i_cong.cwnd : i_cong.cubic_west;
  assign est_base = epoch_start ? 32'd0 : i_cong.cubic_est_bytes;
  assign est_total = {1'b0, est_base} + {1'b0, i_acked};

  // W_est grows by alpha_cubic (17/32) MSS per cwnd of bytes acknowledged. Both
  // outcomes and their compares are formed side by side to keep X2 at one add,
  // one compare and a select.
  logic [33:0] est_over;
  logic [31:0] west_step;
  logic est_wrap;

  assign est_over = {2'b0, est_base} + {2'b0, i_acked} - {2'b0, i_cong.cwnd};
  assign est_wrap = !est_over[33];
  assign west_step = west_base + {16'd0, i_mss[15:1]} + {21'd0, i_mss[15:5]};
  assign west_nxt = est_wrap ? west_step : west_base;
  assign est_nxt = est_wrap ? est_over[31:0] : est_total[31:0];
  assign reno_friendly = i_cong.cubic_cnt_valid &&
      (est_wrap ? i_cong.cubic_wnow < west_step : i_cong.cubic_wnow < west_base);

  // Growth credit toward the target, less one growth count
  logic [33:0] credit_left;

  assign credit_total = {1'b0, i_cong.bytes_acked} + {1'b0, i_acked};
  assign credit_left  = {2'b0, i_cong.bytes_acked} + {2'b0, i_acked} - {2'b0, i_cong.cubic_cnt};
  assign cubic_grow   = !credit_left[33];

  // ECE window. DCTCP keeps its observation window in these fields, and
  // NewReno and CUBIC the flight left at their last reduction, which an RTO or
  // a fast recovery also starts, so ECE cuts at most once per window of data.
  logic [31:0] ce_base;
  logic [31:0] total_base;
  logic window_close;
  logic [31:0] next_window;
  logic reduced_base;
  logic ack_counted;
  logic dctcp_ack;
  logic dctcp_cut;
  logic ece_cut;
  logic [31:0] dctcp_ssthresh;

  assign ack_counted = i_ack_new || i_partial_ack || i_full_ack;
  assign dctcp_ack = i_algo == CC_DCTCP && ack_counted;
  assign ce_base = i_cong.dctcp_req_alpha ? 32'd0 : i_cong.dctcp_ce_bytes;
  assign total_base = i_cong.dctcp_req_alpha ? 32'd0 : i_cong.dctcp_total_bytes;
  assign window_close = i_acked > i_cong.dctcp_window_end;
  assign next_window = (i_flight > i_acked) ? i_flight - i_acked : 32'd0;
  assign reduced_base = window_close ? 1'b0 : i_cong.dctcp_reduced;
  assign dctcp_cut = dctcp_ack && i_ece && !reduced_base;
  assign ece_cut = i_algo != CC_DCTCP && i_ack_new && i_ece && !reduced_base;
  assign dctcp_ssthresh = (i_dctcp_window > (mss << 1)) ? i_dctcp_window : (mss << 1);

  // Bank update
  always_comb begin
    o_cong = i_cong;
    o_cong.cc_mss = i_mss;
    o_cong.cubic_req_k = 1'b0;
    o_cong.cubic_req_target = 1'b0;
    o_cong.dctcp_req_alpha = 1'b0;
    o_cong.dctcp_ce_bytes = ce_base;
    o_cong.dctcp_total_bytes = total_base;

    if (i_init) begin
      o_cong = '0;
      o_cong.cwnd = init_cwnd;
      o_cong.ssthresh = 32'hFFFF_FFFF;
      o_cong.rto_us = rto_clamp({1'b0, RTO_INIT_US}, i_cfg.rto_min_us, i_cfg.rto_max_us);
      o_cong.cc_mss = i_mss;
      o_cong.dctcp_alpha = DCTCP_ALPHA_INIT;
    end else if (i_timeout) begin
      o_cong.ssthresh = loss_ssthresh;
      o_cong.cwnd = mss;
      o_cong.bytes_acked = '0;
      o_cong.rto_us = rto_backoff;
      if (i_rto_record) begin
        o_cong.rto_pipe_prev = pipe_prev;
      end
    end else begin
      if (i_recovery_enter) begin
        o_cong.ssthresh = loss_ssthresh;
        o_cong.cwnd = i_sack_recovery ? loss_ssthresh : loss_ssthresh + mss * 3;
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
      end else if (i_rto_undo) begin
        o_cong.ssthresh = i_cong.rto_pipe_prev;
        o_cong.cwnd = undo_cwnd;
        o_cong.bytes_acked = '0;
      end else if (i_ack_new) begin
        if (in_slow_start) begin
          o_cong.cwnd = i_cong.cwnd + slow_start_inc;
        end else if (i_algo == CC_CUBIC && i_cong.cubic_k_valid) begin
          o_cong.cubic_epoch_valid = 1'b1;
          if (epoch_start) begin
            o_cong.cubic_epoch = now_tick;
          end
          o_cong.cubic_west = west_nxt;
          o_cong.cubic_est_bytes = est_nxt;
          if (epoch_start || elapsed != i_cong.cubic_req_tick) begin
            o_cong.cubic_req_target = 1'b1;
            o_cong.cubic_req_tick   = elapsed;
          end

          if (reno_friendly) begin
            if (west_nxt > i_cong.cwnd) begin
              o_cong.cwnd = west_nxt;
            end
            o_cong.bytes_acked = '0;
          end else if (i_cong.cubic_cnt_valid) begin
            if (cubic_grow) begin
              o_cong.cwnd = i_cong.cwnd + mss;
              o_cong.bytes_acked = credit_left[31:0];
            end else begin
              o_cong.bytes_acked = credit_total[31:0];
            end
          end else if (bytes_total >= {1'b0, i_cong.cwnd}) begin
            o_cong.cwnd = i_cong.cwnd + mss;
            o_cong.bytes_acked = bytes_total[31:0] - i_cong.cwnd;
          end else begin
            o_cong.bytes_acked = bytes_total[31:0];
          end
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

      // DCTCP counts every acknowledged byte and the ones echoed with ECE
      if (dctcp_ack) begin
        o_cong.dctcp_ce_bytes = ce_base + (i_ece ? i_acked : 32'd0);
        o_cong.dctcp_total_bytes = total_base + i_acked;
        o_cong.dctcp_reduced = reduced_base;
        if (window_close) begin
          o_cong.dctcp_req_alpha  = 1'b1;
          o_cong.dctcp_window_end = next_window;
        end else begin
          o_cong.dctcp_window_end = i_cong.dctcp_window_end - i_acked;
        end
        if (dctcp_cut) begin
          o_cong.ssthresh = dctcp_ssthresh;
          o_cong.cwnd = dctcp_ssthresh;
          o_cong.bytes_acked = '0;
          o_cong.dctcp_reduced = 1'b1;
          o_cong.ece_cuts = i_cong.ece_cuts + 1'b1;
        end
      end

      // NewReno and CUBIC react to ECE as to a loss, without a retransmission
      // (RFC 3168 section 6.1.2)
      if (i_algo != CC_DCTCP && ack_counted) begin
        o_cong.dctcp_reduced = reduced_base;
        o_cong.dctcp_window_end = window_close ? '0 : i_cong.dctcp_window_end - i_acked;
      end
      if (ece_cut) begin
        o_cong.ssthresh = loss_ssthresh;
        o_cong.cwnd = loss_ssthresh;
        o_cong.bytes_acked = '0;
        o_cong.dctcp_reduced = 1'b1;
        o_cong.dctcp_window_end = next_window;
        o_cong.ece_cuts = i_cong.ece_cuts + 1'b1;
      end

      // Side results
      if (i_result_valid) begin
        if (i_result.k_valid && i_result.gen == i_cong.cubic_gen) begin
          o_cong.cubic_wmax = i_result.wmax;
          o_cong.cubic_k = i_result.k;
          o_cong.cubic_k_valid = 1'b1;
        end
        if (i_result.target_valid && i_result.gen == i_cong.cubic_gen &&
            i_cong.cubic_epoch_valid) begin
          o_cong.cubic_wnow = i_result.wnow;
          o_cong.cubic_cnt = i_result.cnt;
          o_cong.cubic_cnt_valid = 1'b1;
        end
        if (i_result.alpha_valid) begin
          o_cong.dctcp_alpha = i_result.alpha;
        end
      end
    end

    // A loss starts the ECE window of NewReno and CUBIC too
    if (!i_init && i_algo != CC_DCTCP && (i_timeout || i_recovery_enter)) begin
      o_cong.dctcp_reduced = 1'b1;
      o_cong.dctcp_window_end = i_flight;
    end

    // A CUBIC congestion event restarts the epoch and asks for K
    if (!i_init && i_algo == CC_CUBIC && (i_timeout || i_recovery_enter || ece_cut)) begin
      o_cong.cubic_gen = i_cong.cubic_gen + 1'b1;
      o_cong.cubic_fast_conv = i_cong.cwnd < i_cong.cubic_wmax;
      o_cong.cubic_wmax = i_cong.cwnd;
      o_cong.cubic_req_k = 1'b1;
      o_cong.cubic_k_valid = 1'b0;
      o_cong.cubic_epoch_valid = 1'b0;
      o_cong.cubic_cnt_valid = 1'b0;
    end
  end

  assign o_changed = i_init || i_timeout || i_recovery_enter || i_dup_inflate || i_full_ack ||
      i_partial_ack || i_ack_new || i_rto_undo || i_rtt_valid || i_result_valid;

endmodule

// Congestion control and retransmission timeout for one event in X2
//
// The receive compute classifies the event in X1 and hands the registered
// decision here in X2, with the RFC 6298 estimator already formed in X1
// (rtt_estimate). We form the RTO, and run NewReno with byte counting, CUBIC
// or DCTCP on the congestion bank. Anything
// that needs a multiply chain or a divide (CUBIC K and targets, DCTCP alpha) is
// raised as a request flag in the bank write, computed by bmj_cc_side, and
// applied here when its result comes back with a later event. The DCTCP cut
// comes formed from X1, so it holds from the next event on.
module bmj_cc
  import bmj_pkg::*;
  import bmj_ctx_pkg::*;
  import bmj_cc_pkg::*;
(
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
    input rtt_est_t i_rtt_est,
    // Defaults keep instances that predate CUBIC and DCTCP on NewReno behaviour
    input logic [TICK_W-1:0] i_now_us = '0,
    input logic i_ece = 1'b0,
    input logic [31:0] i_dctcp_window = '0,
    input logic i_result_valid = 1'b0,
    input cc_result_t i_result = '0,
    // A SACK recovery that starts late in X2, on an event with no other request
    input logic i_late_enter = 1'b0,
    output cong_t o_cong,
    output logic o_changed,
    output logic [31:0] o_base_cwnd,
    output logic [31:0] o_loss_ssthresh
);

  localparam int RTO_W = RTO_US_W;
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
  logic [32:0] bytes_total;
  logic in_slow_start;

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

  // Loss ssthresh and the NewReno recovery window. The compare with 2 SMSS
  // and the 3 SMSS of inflation are sums of their own from the flight, so
  // either window is one carry chain and a pick. Adding a multiple of 256
  // leaves the bits that beta_cubic drops as they were.
  logic [40:0] beta_over;
  logic reduced_big;
  logic [40:0] beta_inflated;
  logic [31:0] reduced_inflated;
  logic [31:0] floor_inflated;
  logic [31:0] recovery_cwnd;

  assign beta_over = {1'b0, beta_flight} - {16'd0, mss[15:0], 9'd0} - 41'd256;
  assign reduced_big = (i_algo == CC_CUBIC) ? !beta_over[40] : (half_flight > (mss << 1));
  assign loss_ssthresh = (reduced_flight & {32{reduced_big}}) | ((mss << 1) & {32{!reduced_big}});
  assign beta_inflated = {1'b0, beta_flight} + {16'd0, mss[15:0], 9'd0} + {17'd0, mss[15:0], 8'd0};
  assign reduced_inflated = (i_algo == CC_CUBIC) ? beta_inflated[39:8] : half_flight + mss * 3;
  assign floor_inflated = mss * 5;
  assign recovery_cwnd = (reduced_inflated & {32{reduced_big}}) |
      (floor_inflated & {32{!reduced_big}});

  // Slow start, with both sums formed before the byte-counting limit picks
  logic slow_start_capped;
  logic [31:0] slow_start_cwnd;

  assign slow_start_capped = i_acked > mss * ABC_LIMIT_SEGS;
  assign slow_start_cwnd = ((i_cong.cwnd + mss * ABC_LIMIT_SEGS) & {32{slow_start_capped}}) |
      ((i_cong.cwnd + i_acked) & {32{!slow_start_capped}});
  assign bytes_total = {1'b0, i_cong.bytes_acked} + {1'b0, i_acked};
  assign in_slow_start = i_cong.cwnd < i_cong.ssthresh;

  // RTO from the estimator formed in X1. The clamp compares are sums of their
  // own, so the RTO takes one carry chain behind the registers.
  logic [RTO_W-1:0] rto_var;
  logic [RTO_W-4:0] rto_srtt;
  logic [RTO_W+1:0] rto_over;
  logic [RTO_W+1:0] rto_under;

  assign srtt8_nxt = i_rtt_est.srtt_us8;
  assign rttvar4_nxt = i_rtt_est.rttvar_us4;

  // The compare with the clock granule is against a constant
  assign rto_var = (rttvar4_nxt > CLOCK_GRANULE_US) ? rttvar4_nxt : CLOCK_GRANULE_US;
  assign rto_srtt = srtt8_nxt[RTO_W-1:3];
  assign rto_raw = {4'd0, rto_srtt} + {1'b0, rto_var};
  assign rto_over = {5'd0, rto_srtt} + {2'd0, rto_var} - {2'd0, i_cfg.rto_max_us} - 1'b1;
  assign rto_under = {5'd0, rto_srtt} + {2'd0, rto_var} - {2'd0, i_cfg.rto_min_us};
  assign rto_backoff = (i_cong.rto_us >= (i_cfg.rto_max_us >> 1)) ? i_cfg.rto_max_us :
      (i_cong.rto_us << 1);

  function automatic logic [RTO_W-1:0] rto_clamp(
      input logic [RTO_W:0] value, input logic [RTO_W-1:0] low, input logic [RTO_W-1:0] high);
    if (value > {1'b0, high}) return high;
    if (value < {1'b0, low}) return low;
    return value[RTO_W-1:0];
  endfunction

  always_comb begin
    if (!rto_over[RTO_W+1]) begin
      rto_nxt = i_cfg.rto_max_us;
    end else if (rto_under[RTO_W+1]) begin
      rto_nxt = i_cfg.rto_min_us;
    end else begin
      rto_nxt = rto_raw[RTO_W-1:0];
    end
  end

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

  // Whether base + 17/32 MSS, wrapped at 32 bits as the sum itself is, lies
  // above the other value. Only the carries of the two sums are read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic step_above(input logic [31:0] base, input logic [15:0] smss,
                                      input logic [31:0] other);
    logic [33:0] total;
    logic [33:0] over;
    total = {2'b0, base} + {18'd0, smss[15:1]} + {23'd0, smss[15:5]};
    over  = {2'b0, base} + {18'd0, smss[15:1]} + {23'd0, smss[15:5]} - {2'b0, other} - 34'd1;
    return total[32] ? (over[33:32] == 2'b01) : !over[33];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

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

  // The compares with the grown W_est are sums of their own beside it
  logic step_above_wnow;
  logic step_above_cwnd;
  logic west_nxt_above_wnow;
  logic west_nxt_above_cwnd;

  assign step_above_wnow = step_above(west_base, i_mss, i_cong.cubic_wnow);
  assign step_above_cwnd = step_above(west_base, i_mss, i_cong.cwnd);
  assign west_nxt_above_wnow = est_wrap ? step_above_wnow : west_base > i_cong.cubic_wnow;
  assign west_nxt_above_cwnd = est_wrap ? step_above_cwnd : west_base > i_cong.cwnd;
  assign reno_friendly = i_cong.cubic_cnt_valid && west_nxt_above_wnow;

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
  cong_t cong_base;
  cong_t cong_late;

  always_comb begin
    cong_base = i_cong;
    cong_base.cc_mss = i_mss;
    cong_base.cubic_req_k = 1'b0;
    cong_base.cubic_req_target = 1'b0;
    cong_base.dctcp_req_alpha = 1'b0;
    cong_base.dctcp_ce_bytes = ce_base;
    cong_base.dctcp_total_bytes = total_base;

    if (i_init) begin
      cong_base = '0;
      cong_base.cwnd = init_cwnd;
      cong_base.ssthresh = 32'hFFFF_FFFF;
      cong_base.rto_us = rto_clamp({1'b0, RTO_INIT_US}, i_cfg.rto_min_us, i_cfg.rto_max_us);
      cong_base.cc_mss = i_mss;
      cong_base.dctcp_alpha = DCTCP_ALPHA_INIT;
    end else if (i_timeout) begin
      cong_base.ssthresh = loss_ssthresh;
      cong_base.cwnd = mss;
      cong_base.bytes_acked = '0;
      cong_base.rto_us = rto_backoff;
      if (i_rto_record) begin
        cong_base.rto_pipe_prev = pipe_prev;
      end
    end else begin
      if (i_recovery_enter) begin
        cong_base.ssthresh = loss_ssthresh;
        cong_base.cwnd = i_sack_recovery ? loss_ssthresh : recovery_cwnd;
        cong_base.bytes_acked = '0;
      end else if (i_dup_inflate) begin
        cong_base.cwnd = i_cong.cwnd + mss;
      end else if (i_full_ack) begin
        cong_base.cwnd = i_cong.ssthresh;
        cong_base.bytes_acked = '0;
      end else if (i_partial_ack) begin
        if (i_acked >= i_cong.cwnd) begin
          cong_base.cwnd = mss;
        end else if (i_acked >= mss) begin
          cong_base.cwnd = i_cong.cwnd - i_acked + mss;
        end else begin
          cong_base.cwnd = i_cong.cwnd - i_acked;
        end
      end else if (i_rto_undo) begin
        cong_base.ssthresh = i_cong.rto_pipe_prev;
        cong_base.cwnd = undo_cwnd;
        cong_base.bytes_acked = '0;
      end else if (i_ack_new) begin
        if (in_slow_start) begin
          cong_base.cwnd = slow_start_cwnd;
        end else if (i_algo == CC_CUBIC && i_cong.cubic_k_valid) begin
          cong_base.cubic_epoch_valid = 1'b1;
          if (epoch_start) begin
            cong_base.cubic_epoch = now_tick;
          end
          cong_base.cubic_west = west_nxt;
          cong_base.cubic_est_bytes = est_nxt;
          if (epoch_start || elapsed != i_cong.cubic_req_tick) begin
            cong_base.cubic_req_target = 1'b1;
            cong_base.cubic_req_tick   = elapsed;
          end

          if (reno_friendly) begin
            if (west_nxt_above_cwnd) begin
              cong_base.cwnd = west_nxt;
            end
            cong_base.bytes_acked = '0;
          end else if (i_cong.cubic_cnt_valid) begin
            if (cubic_grow) begin
              cong_base.cwnd = i_cong.cwnd + mss;
              cong_base.bytes_acked = credit_left[31:0];
            end else begin
              cong_base.bytes_acked = credit_total[31:0];
            end
          end else if (bytes_total >= {1'b0, i_cong.cwnd}) begin
            cong_base.cwnd = i_cong.cwnd + mss;
            cong_base.bytes_acked = bytes_total[31:0] - i_cong.cwnd;
          end else begin
            cong_base.bytes_acked = bytes_total[31:0];
          end
        end else if (bytes_total >= {1'b0, i_cong.cwnd}) begin
          cong_base.cwnd = i_cong.cwnd + mss;
          cong_base.bytes_acked = bytes_total[31:0] - i_cong.cwnd;
        end else begin
          cong_base.bytes_acked = bytes_total[31:0];
        end
      end

      if (i_rtt_valid) begin
        cong_base.srtt_us8 = srtt8_nxt;
        cong_base.rttvar_us4 = rttvar4_nxt;
        cong_base.rto_us = rto_nxt;
        cong_base.rtt_valid = 1'b1;
      end

      // DCTCP counts every acknowledged byte and the ones echoed with ECE
      if (dctcp_ack) begin
        cong_base.dctcp_ce_bytes = ce_base + (i_ece ? i_acked : 32'd0);
        cong_base.dctcp_total_bytes = total_base + i_acked;
        cong_base.dctcp_reduced = reduced_base;
        if (window_close) begin
          cong_base.dctcp_req_alpha  = 1'b1;
          cong_base.dctcp_window_end = next_window;
        end else begin
          cong_base.dctcp_window_end = i_cong.dctcp_window_end - i_acked;
        end
        if (dctcp_cut) begin
          cong_base.ssthresh = dctcp_ssthresh;
          cong_base.cwnd = dctcp_ssthresh;
          cong_base.bytes_acked = '0;
          cong_base.dctcp_reduced = 1'b1;
          cong_base.ece_cuts = i_cong.ece_cuts + 1'b1;
        end
      end

      // NewReno and CUBIC react to ECE as to a loss, without a retransmission
      // (RFC 3168 section 6.1.2)
      if (i_algo != CC_DCTCP && ack_counted) begin
        cong_base.dctcp_reduced = reduced_base;
        cong_base.dctcp_window_end = window_close ? '0 : i_cong.dctcp_window_end - i_acked;
      end
      if (ece_cut) begin
        cong_base.ssthresh = loss_ssthresh;
        cong_base.cwnd = loss_ssthresh;
        cong_base.bytes_acked = '0;
        cong_base.dctcp_reduced = 1'b1;
        cong_base.dctcp_window_end = next_window;
        cong_base.ece_cuts = i_cong.ece_cuts + 1'b1;
      end

      // Side results
      if (i_result_valid) begin
        if (i_result.k_valid && i_result.gen == i_cong.cubic_gen) begin
          cong_base.cubic_wmax = i_result.wmax;
          cong_base.cubic_k = i_result.k;
          cong_base.cubic_k_valid = 1'b1;
        end
        if (i_result.target_valid && i_result.gen == i_cong.cubic_gen &&
            i_cong.cubic_epoch_valid) begin
          cong_base.cubic_wnow = i_result.wnow;
          cong_base.cubic_cnt = i_result.cnt;
          cong_base.cubic_cnt_valid = 1'b1;
        end
        if (i_result.alpha_valid) begin
          cong_base.dctcp_alpha = i_result.alpha;
        end
      end
    end

    // A loss starts the ECE window of NewReno and CUBIC too
    if (!i_init && i_algo != CC_DCTCP && (i_timeout || i_recovery_enter)) begin
      cong_base.dctcp_reduced = 1'b1;
      cong_base.dctcp_window_end = i_flight;
    end

    // A CUBIC congestion event restarts the epoch and asks for K
    if (!i_init && i_algo == CC_CUBIC && (i_timeout || i_recovery_enter || ece_cut)) begin
      cong_base.cubic_gen = i_cong.cubic_gen + 1'b1;
      cong_base.cubic_fast_conv = i_cong.cwnd < i_cong.cubic_wmax;
      cong_base.cubic_wmax = i_cong.cwnd;
      cong_base.cubic_req_k = 1'b1;
      cong_base.cubic_k_valid = 1'b0;
      cong_base.cubic_epoch_valid = 1'b0;
      cong_base.cubic_cnt_valid = 1'b0;
    end
  end

  // A SACK recovery started late in X2 overlays its loss on the bank value.
  // The event carries no other request, so this equals the full evaluation
  // with the recovery requested, and the late bit only drives the last select.
  always_comb begin
    cong_late = cong_base;
    cong_late.ssthresh = loss_ssthresh;
    cong_late.cwnd = loss_ssthresh;
    cong_late.bytes_acked = '0;
    if (i_algo != CC_DCTCP) begin
      cong_late.dctcp_reduced = 1'b1;
      cong_late.dctcp_window_end = i_flight;
    end
    if (i_algo == CC_CUBIC) begin
      cong_late.cubic_gen = i_cong.cubic_gen + 1'b1;
      cong_late.cubic_fast_conv = i_cong.cwnd < i_cong.cubic_wmax;
      cong_late.cubic_wmax = i_cong.cwnd;
      cong_late.cubic_req_k = 1'b1;
      cong_late.cubic_k_valid = 1'b0;
      cong_late.cubic_epoch_valid = 1'b0;
      cong_late.cubic_cnt_valid = 1'b0;
    end
  end

  assign o_cong = i_late_enter ? cong_late : cong_base;
  assign o_base_cwnd = cong_base.cwnd;
  assign o_loss_ssthresh = loss_ssthresh;

  assign o_changed = i_init || i_timeout || i_recovery_enter || i_dup_inflate || i_full_ack ||
      i_partial_ack || i_ack_new || i_rto_undo || i_rtt_valid || i_result_valid || i_late_enter;

endmodule

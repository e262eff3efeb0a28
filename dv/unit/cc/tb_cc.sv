// Random testbench of bmj_cc against RFC 6298, RFC 5681, RFC 3465 and RFC 6582
//
// The testbench plays the congestion bank: each step feeds the last output back
// as the bank value. The reference keeps cwnd and ssthresh in integer bytes and
// the RTT estimator in real numbers, straight from the RFC formulas.
module tb_cc;
  import bmj_pkg::*;
  import bmj_ctx_pkg::*;

  localparam int STEPS = 20000;
  localparam int RTT_W = 20;
  localparam real CLOCK_GRANULE_US = 1024.0;
  localparam real RTO_TOLERANCE_US = 8.0;
  localparam int ABC_L = 2;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > STEPS * 4) begin
      $display("TEST FAILED: watchdog");
      $fatal(1, "watchdog");
    end
  end

  cfg_t cfg;
  cong_t cong_in;
  cong_t cong_out;
  logic [15:0] mss;
  logic init;
  logic ack_new;
  logic [31:0] acked;
  logic dup_inflate;
  logic recovery_enter;
  logic partial_ack;
  logic full_ack;
  logic timeout;
  logic [31:0] flight;
  logic rtt_valid;
  logic [RTT_W-1:0] rtt_us;
  bmj_cc_pkg::rtt_est_t rtt_est;
  logic changed;

  // The receive compute forms the estimate in X1 from the same bank value
  assign rtt_est = bmj_cc_pkg::rtt_estimate(
      cong_in.srtt_us8, cong_in.rttvar_us4, cong_in.rtt_valid, rtt_us
  );

  bmj_cc u_cc (
      .i_cfg           (cfg),
      .i_cong          (cong_in),
      .i_mss           (mss),
      .i_algo          (CC_NEWRENO),
      .i_init          (init),
      .i_ack_new       (ack_new),
      .i_acked         (acked),
      .i_dup_inflate   (dup_inflate),
      .i_recovery_enter(recovery_enter),
      .i_partial_ack   (partial_ack),
      .i_full_ack      (full_ack),
      .i_timeout       (timeout),
      .i_flight        (flight),
      .i_rtt_valid     (rtt_valid),
      .i_rtt_est       (rtt_est),
      .o_cong          (cong_out),
      .o_changed       (changed)
  );

  // Reference state
  longint ref_cwnd;
  longint ref_ssthresh;
  longint ref_bytes_acked;
  real ref_srtt;
  real ref_rttvar;
  real ref_rto;
  real ref_backoff;
  bit ref_have_rtt;
  bit in_recovery;
  string step;

  task automatic fail(input string what);
    $display("TEST FAILED: [%s] %s", step, what);
    $fatal(1, "mismatch");
  endtask

  function automatic longint lmax(input longint a, input longint b);
    return (a > b) ? a : b;
  endfunction

  function automatic longint lmin(input longint a, input longint b);
    return (a < b) ? a : b;
  endfunction

  function automatic real rclamp(input real value, input real low, input real high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  task automatic clear_inputs();
    init = 1'b0;
    ack_new = 1'b0;
    acked = '0;
    dup_inflate = 1'b0;
    recovery_enter = 1'b0;
    partial_ack = 1'b0;
    full_ack = 1'b0;
    timeout = 1'b0;
    flight = '0;
    rtt_valid = 1'b0;
    rtt_us = '0;
  endtask

  // Apply the inputs, let the logic settle, compare and feed the bank back
  task automatic apply();
    @(negedge clk);
    #1;
    if (longint'(cong_out.cwnd) != ref_cwnd) begin
      $display("cwnd %0d expected %0d", cong_out.cwnd, ref_cwnd);
      fail("cwnd");
    end
    if (longint'(cong_out.ssthresh) != ref_ssthresh) begin
      $display("ssthresh %0d expected %0d", cong_out.ssthresh, ref_ssthresh);
      fail("ssthresh");
    end
    if (!in_recovery && longint'(cong_out.bytes_acked) != ref_bytes_acked) begin
      $display("bytes_acked %0d expected %0d", cong_out.bytes_acked, ref_bytes_acked);
      fail("bytes_acked");
    end
    // The fixed-point estimate is a few microseconds off the real one, and each
    // backoff doubles that difference along with the RTO
    if ((real'(cong_out.rto_us) - ref_rto) > RTO_TOLERANCE_US * ref_backoff ||
        (ref_rto - real'(cong_out.rto_us)) > RTO_TOLERANCE_US * ref_backoff) begin
      $display("rto %0d expected %f (srtt %f rttvar %f)", cong_out.rto_us, ref_rto, ref_srtt,
               ref_rttvar);
      fail("rto");
    end
    if (ref_have_rtt) begin
      if ((real'(cong_out.srtt_us8) / 8.0 - ref_srtt) > 2.0 ||
          (ref_srtt - real'(cong_out.srtt_us8) / 8.0) > 2.0) begin
        fail("srtt");
      end
    end
    cong_in = cong_out;
    clear_inputs();
  endtask

  int smss;
  int kind;
  int count_rtt;
  int count_ca;
  int count_recovery;
  int count_timeout;
  int count_clamped;

  initial begin
    cfg = '0;
    cfg.rto_min_us = 24'd1_000;
    cfg.rto_max_us = 24'd4_000_000;
    cong_in = '0;
    clear_inputs();
    count_rtt = 0;
    count_ca = 0;
    count_recovery = 0;
    count_timeout = 0;
    count_clamped = 0;

    for (int round = 0; round < 4; round++) begin
      // Connection start (RFC 6928 initial window, RFC 6298 section 2.1 RTO)
      step = $sformatf("init %0d", round);
      smss = (round % 2 == 0) ? 1448 : 8948;
      mss  = 16'(smss);
      if (round == 2) cfg.rto_min_us = 24'd200_000;
      init = 1'b1;
      ref_cwnd = 10 * smss;
      ref_ssthresh = 64'hFFFF_FFFF;
      ref_bytes_acked = 0;
      ref_rto = rclamp(1_000_000.0, real'(cfg.rto_min_us), real'(cfg.rto_max_us));
      ref_have_rtt = 1'b0;
      ref_backoff = 1.0;
      in_recovery = 1'b0;
      apply();

      for (int i = 0; i < STEPS / 4; i++) begin
        step   = $sformatf("round %0d step %0d", round, i);
        kind   = $urandom_range(0, 99);
        flight = 32'($urandom_range(0, 64 * smss));

        if (in_recovery) begin
          if (kind < 50) begin
            // Further duplicate ACK: inflate by one SMSS (RFC 6582 section 3.2 step 4)
            dup_inflate = 1'b1;
            ref_cwnd = ref_cwnd + smss;
          end else if (kind < 80) begin
            // Partial ACK: deflate by the amount acknowledged, add back one SMSS
            partial_ack = 1'b1;
            acked = 32'($urandom_range(1, 3 * smss));
            if (longint'(acked) >= ref_cwnd) ref_cwnd = smss;
            else if (acked >= smss) ref_cwnd = ref_cwnd - acked + smss;
            else ref_cwnd = ref_cwnd - acked;
          end else begin
            // Full ACK: cwnd = ssthresh
            full_ack = 1'b1;
            acked = 32'($urandom_range(1, 3 * smss));
            ref_cwnd = ref_ssthresh;
            ref_bytes_acked = 0;
            in_recovery = 1'b0;
          end
        end else if (kind < 70) begin
          // New ACK (RFC 5681 section 3.1 with RFC 3465 byte counting, L = 2)
          ack_new = 1'b1;
          acked   = 32'($urandom_range(1, 4 * smss));
          if (ref_cwnd < ref_ssthresh) begin
            ref_cwnd = ref_cwnd + lmin(longint'(acked), ABC_L * smss);
          end else begin
            count_ca++;
            ref_bytes_acked = ref_bytes_acked + acked;
            if (ref_bytes_acked >= ref_cwnd) begin
              ref_bytes_acked = ref_bytes_acked - ref_cwnd;
              ref_cwnd = ref_cwnd + smss;
            end
          end
        end else if (kind < 85) begin
          // Third duplicate ACK: fast retransmit (RFC 5681 section 3.2 steps 2 and 3)
          recovery_enter = 1'b1;
          count_recovery++;
          ref_ssthresh = lmax(longint'(flight) / 2, 2 * smss);
          ref_cwnd = ref_ssthresh + 3 * smss;
          ref_bytes_acked = 0;
          in_recovery = 1'b1;
        end else if (kind < 90) begin
          // Retransmission timeout (RFC 5681 section 3.1, RFC 6298 section 5.5)
          timeout = 1'b1;
          count_timeout++;
          ref_ssthresh = lmax(longint'(flight) / 2, 2 * smss);
          ref_cwnd = smss;
          ref_bytes_acked = 0;
          ref_rto = ref_rto * 2.0;
          ref_backoff = ref_backoff * 2.0;
          if (ref_rto > real'(cfg.rto_max_us)) ref_rto = real'(cfg.rto_max_us);
        end

        // RTT sample from a timestamp echo on new data (RFC 6298 section 2)
        if (!timeout && !recovery_enter && $urandom_range(0, 2) == 0) begin
          real sample;
          real raw_rto;
          rtt_valid = 1'b1;
          count_rtt++;
          if ($urandom_range(0, 9) == 0) begin
            rtt_us = RTT_W'($urandom_range(0, (1 << RTT_W) - 1));
          end else begin
            rtt_us = RTT_W'($urandom_range(20_000, 60_000));
          end
          sample = real'(rtt_us);
          if (!ref_have_rtt) begin
            ref_srtt = sample;
            ref_rttvar = sample / 2.0;
            ref_have_rtt = 1'b1;
          end else begin
            ref_rttvar = 0.75 * ref_rttvar + 0.25 * ((ref_srtt > sample) ?
                ref_srtt - sample : sample - ref_srtt);
            ref_srtt = 0.875 * ref_srtt + 0.125 * sample;
          end
          raw_rto = ref_srtt + ((4.0 * ref_rttvar > CLOCK_GRANULE_US) ? 4.0 * ref_rttvar :
              CLOCK_GRANULE_US);
          if (raw_rto < real'(cfg.rto_min_us) || raw_rto > real'(cfg.rto_max_us)) begin
            count_clamped++;
          end
          ref_rto = rclamp(raw_rto, real'(cfg.rto_min_us), real'(cfg.rto_max_us));
          ref_backoff = 1.0;
        end
        apply();
      end
    end

    $display("samples %0d, congestion avoidance steps %0d, recoveries %0d, timeouts %0d",
             count_rtt, count_ca, count_recovery, count_timeout);
    if (count_rtt < 1000 || count_ca < 1000 || count_recovery < 100 || count_timeout < 100) begin
      fail("too few cases of some kind");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

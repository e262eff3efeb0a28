// CUBIC and DCTCP window trajectories of bmj_cc and bmj_cc_side against a real-number model
//
// The testbench plays the congestion bank and the hookup of the side engines:
// a bank write that raises a request goes to bmj_cc_side, and its result comes
// back as an event of its own before the next ACK. The model follows RFC 9438
// and RFC 8257 in real arithmetic with beta 0.7, C 0.4 and g 1/16.
module tb_cc_algo;
  import bmj_pkg::*;
  import bmj_ctx_pkg::*;
  import bmj_cc_pkg::*;

  localparam int RTT_W = 20;
  localparam real BETA = 0.7;
  localparam real C_CUBIC = 0.4;
  localparam real TICK_S = 1024.0e-6;
  localparam int SIDE_WAIT = 100;
  localparam int ENGINE_REQUESTS = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Device under test
  cfg_t cfg;
  cong_t cong_in;
  cong_t cong_out;
  cc_algo_e algo;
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
  logic [TICK_W-1:0] now_us;
  logic ece;
  logic result_valid;
  cc_result_t result;
  logic changed;
  logic [31:0] dctcp_window;

  // The DCTCP cut is formed in X1 from the bank value the event reads
  bmj_cc_dctcp_cut u_cut (
      .i_cwnd  (cong_in.cwnd),
      .i_alpha (cong_in.dctcp_alpha),
      .o_window(dctcp_window)
  );

  // A second cut unit for random operands
  logic [31:0] check_cwnd;
  logic [15:0] check_alpha;
  logic [31:0] check_window;

  bmj_cc_dctcp_cut u_cut_check (
      .i_cwnd  (check_cwnd),
      .i_alpha (check_alpha),
      .o_window(check_window)
  );

  // The receive compute forms the estimate in X1 from the same bank value
  assign rtt_est = bmj_cc_pkg::rtt_estimate(
      cong_in.srtt_us8, cong_in.rttvar_us4, cong_in.rtt_valid, rtt_us
  );

  bmj_cc u_cc (
      .i_cfg           (cfg),
      .i_cong          (cong_in),
      .i_mss           (mss),
      .i_algo          (algo),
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
      .i_now_us        (now_us),
      .i_ece           (ece),
      .i_dctcp_window  (dctcp_window),
      .i_result_valid  (result_valid),
      .i_result        (result),
      .o_cong          (cong_out),
      .o_changed       (changed)
  );

  logic side_valid;
  cong_t side_cong;
  logic side_out_valid;
  logic [CONN_W-1:0] side_conn;
  logic [INC_W-1:0] side_inc;
  cc_result_t side_result;

  bmj_cc_side u_side (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_valid (side_valid),
      .i_conn  (CONN_W'(5)),
      .i_inc   (INC_W'(3)),
      .i_cong  (side_cong),
      .o_valid (side_out_valid),
      .o_conn  (side_conn),
      .o_inc   (side_inc),
      .o_result(side_result)
  );

  // Model state
  real m_cwnd;
  real m_ssthresh;
  real m_credit;
  real m_wmax;
  real m_k;
  bit m_k_valid;
  bit m_epoch_valid;
  longint m_epoch;
  longint m_req_tick;
  real m_west;
  real m_est;
  bit m_cnt_valid;
  real m_cnt;
  real m_wnow;
  real m_srtt;
  real m_alpha;
  real m_ce;
  real m_total;
  real m_window_end;
  bit m_reduced;
  real m_ack_cwnd;
  bit m_fast_conv;
  real m_event_cwnd;

  longint time_us;
  int smss;
  string step;
  int errors;
  int count_concave;
  int count_convex;
  int count_friendly;
  int count_cubic_growth;
  int count_fast_conv;
  int count_cuts;
  int count_windows;
  real fraction_sum;
  int fraction_count;
  int count_k;
  int count_target;
  int count_acks;

  task automatic fail(input string what);
    $display("TEST FAILED: [%s] %s", step, what);
    errors++;
    $fatal(1, "mismatch");
  endtask

  function automatic real rabs(input real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic real rmax(input real a, input real b);
    return (a > b) ? a : b;
  endfunction

  function automatic real rmin(input real a, input real b);
    return (a < b) ? a : b;
  endfunction

  function automatic real cbrt(input real value);
    return (value <= 0.0) ? 0.0 : $pow(value, 1.0 / 3.0);
  endfunction

  // Window tolerance: 2 MSS plus 1/64 of the model window
  function automatic bit window_close(input longint rtl, input real model);
    return rabs(real'(rtl) - model) <= 2.0 * real'(smss) + model / 64.0;
  endfunction

  function automatic real w_cubic(input real t_s);
    return C_CUBIC * real'(smss) * (t_s - m_k) * (t_s - m_k) * (t_s - m_k) + m_wmax;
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
    ece = 1'b0;
    result_valid = 1'b0;
    result = '0;
  endtask

  task automatic compare_windows();
    if ($test$plusargs("trace"))
      $display(
          "%s cwnd %0d model %0.1f ss %0d model %0.1f kv %0d",
          step,
          cong_out.cwnd,
          m_cwnd,
          cong_out.ssthresh,
          m_ssthresh,
          cong_out.cubic_k_valid
      );
    if (!window_close(longint'(cong_out.cwnd), m_cwnd)) begin
      $display("cwnd %0d model %0.1f", cong_out.cwnd, m_cwnd);
      fail("cwnd");
    end
    if (m_ssthresh < 4.0e9 && !window_close(longint'(cong_out.ssthresh), m_ssthresh)) begin
      $display("ssthresh %0d model %0.1f", cong_out.ssthresh, m_ssthresh);
      fail("ssthresh");
    end
  endtask

  // Model side computations, done when the RTL raises the matching request
  task automatic model_k();
    m_wmax = m_fast_conv ? m_event_cwnd * (1.0 + BETA) / 2.0 : m_event_cwnd;
    m_k = cbrt(rmax(m_wmax - m_ssthresh, 0.0) / (C_CUBIC * real'(smss)));
    m_k_valid = 1'b1;
  endtask

  task automatic model_target(input longint tick);
    real t_s;
    real target;
    t_s = real'(tick) * TICK_S;
    m_wnow = w_cubic(t_s);
    target = rmin(rmax(w_cubic(t_s + m_srtt * 1.0e-6), m_cwnd), 1.5 * m_cwnd);
    m_cnt = (target > m_cwnd) ? m_cwnd * real'(smss) / (target - m_cwnd) : 1.0e30;
    m_cnt_valid = 1'b1;
  endtask

  // Settle, check against the model, then run any side request and its result event
  task automatic apply(input bit check_k);
    cong_t written;
    @(negedge clk);
    #1;
    compare_windows();
    written = cong_out;
    last_written = cong_out;
    cong_in = cong_out;
    clear_inputs();

    if (written.cubic_req_k || written.cubic_req_target || written.dctcp_req_alpha) begin
      @(posedge clk);
      side_valid <= 1'b1;
      side_cong  <= written;
      @(posedge clk);
      side_valid <= 1'b0;
      @(negedge clk);
      for (int i = 0; i < SIDE_WAIT && !side_out_valid; i++) @(negedge clk);
      if (!side_out_valid) fail("no side result");
      if (side_conn != CONN_W'(5) || side_inc != INC_W'(3)) fail("side tag");
      result_valid = 1'b1;
      result = side_result;
      if ($test$plusargs("trace"))
        $display(
            "result gen %0d k %0d/%0d wmax %0d t %0d a %0d gen_in %0d",
            side_result.gen,
            side_result.k_valid,
            side_result.k,
            side_result.wmax,
            side_result.target_valid,
            side_result.alpha_valid,
            cong_in.cubic_gen
        );
      #1;
      // Side results against real arithmetic on the operands of the request
      if (result.k_valid) begin
        real wmax_real;
        real k_ticks;
        count_k++;
        if (written.cubic_fast_conv != m_fast_conv) fail("fast convergence decision");
        model_k();
        wmax_real = real'(written.cubic_wmax) *
            (written.cubic_fast_conv ? (1.0 + BETA) / 2.0 : 1.0);
        k_ticks = cbrt(rmax(real'(result.wmax) - real'(written.ssthresh), 0.0) /
                       (C_CUBIC * real'(smss))) / TICK_S;
        if (rabs(real'(result.k) - k_ticks) > 2.0 + k_ticks / 1024.0) begin
          $display("K %0d ticks, real %0.2f", result.k, k_ticks);
          fail("K");
        end
        if (rabs(real'(result.wmax) - wmax_real) > 2.0 + wmax_real / 1024.0) begin
          $display("W_max %0d, real %0.1f", result.wmax, wmax_real);
          fail("W_max");
        end
      end
      if (result.target_valid) begin
        real distance;
        real wnow_real;
        real wnext_real;
        real target_real;
        real step_rtl;
        distance = (real'(written.cubic_req_tick) - real'(written.cubic_k)) * TICK_S;
        wnow_real = rmax(C_CUBIC * real'(smss) * distance * distance * distance +
                         real'(written.cubic_wmax), 0.0);
        distance = distance + real'(written.srtt_us8 >> 13) * TICK_S;
        wnext_real = C_CUBIC * real'(smss) * distance * distance * distance +
            real'(written.cubic_wmax);
        target_real = rmin(rmax(wnext_real, real'(written.cwnd)), 1.5 * real'(written.cwnd));
        step_rtl = (result.cnt == '1) ? 0.0 : real'(written.cwnd) * real'(smss) / real'(result.cnt);
        if (rabs(real'(result.wnow) - wnow_real) > real'(smss)) begin
          $display("W_cubic(t) %0d, real %0.1f", result.wnow, wnow_real);
          fail("W_cubic(t)");
        end
        if (rabs(
                step_rtl - (target_real - real'(written.cwnd))
            ) > real'(smss) + (target_real - real'(written.cwnd)) / 1024.0) begin
          $display("target step %0.1f, real %0.1f", step_rtl, target_real - real'(written.cwnd));
          fail("target");
        end
        count_target++;
        model_target(m_req_tick);
      end
      if (result.alpha_valid) begin
        if (rabs(real'(result.alpha) / 65536.0 - m_alpha) > 1.0 / 256.0) begin
          $display("alpha %0d/65536, model %0.5f", result.alpha, m_alpha);
          fail("alpha");
        end
      end
      @(negedge clk);
      compare_windows();
      cong_in = cong_out;
      clear_inputs();
    end
    if (check_k && !cong_in.cubic_k_valid) fail("K missing");
  endtask

  // One engine result against the real formulas on its request's operands
  task automatic check_engine(input cong_t request, input cc_result_t answer);
    real mss_real;
    mss_real = real'(request.cc_mss);
    if (answer.gen != request.cubic_gen) fail("engine generation");
    if (answer.k_valid != request.cubic_req_k || answer.target_valid != request.cubic_req_target ||
        answer.alpha_valid != request.dctcp_req_alpha)
      fail("engine result kinds");
    if (answer.k_valid) begin
      real wmax_real;
      real k_ticks;
      count_k++;
      wmax_real = real'(request.cubic_wmax) * (request.cubic_fast_conv ? (1.0 + BETA) / 2.0 : 1.0);
      k_ticks = cbrt(
          rmax(real'(answer.wmax) - real'(request.ssthresh), 0.0) / (C_CUBIC * mss_real)) / TICK_S;
      if (rabs(real'(answer.k) - k_ticks) > 2.0 + k_ticks / 1024.0) begin
        $display("K %0d ticks, real %0.2f (W_max %0d fast %0d ssthresh %0d MSS %0d)", answer.k,
                 k_ticks, request.cubic_wmax, request.cubic_fast_conv, request.ssthresh,
                 request.cc_mss);
        fail("engine K");
      end
      if (rabs(real'(answer.wmax) - wmax_real) > 2.0 + wmax_real / 1024.0) fail("engine W_max");
    end
    if (answer.target_valid) begin
      real distance;
      real wnow_real;
      real target_real;
      real step_rtl;
      count_target++;
      distance = (real'(request.cubic_req_tick) - real'(request.cubic_k)) * TICK_S;
      wnow_real = rmax(
          C_CUBIC * mss_real * distance * distance * distance + real'(request.cubic_wmax), 0.0);
      distance = distance + real'(request.srtt_us8 >> 13) * TICK_S;
      target_real = rmin(
          rmax(
              C_CUBIC * mss_real * distance * distance * distance + real'(request.cubic_wmax),
              real'(request.cwnd)
          ),
          1.5 * real'(request.cwnd)
      );
      step_rtl = (answer.cnt == '1) ? 0.0 : real'(request.cwnd) * mss_real / real'(answer.cnt);
      if (rabs(real'(answer.wnow) - wnow_real) > mss_real) begin
        $display("W_cubic(t) %0d, real %0.1f", answer.wnow, wnow_real);
        fail("engine W_cubic(t)");
      end
      if (rabs(
              step_rtl - (target_real - real'(request.cwnd))
          ) > mss_real + (target_real - real'(request.cwnd)) / 1024.0) begin
        $display("target step %0.1f, real %0.1f", step_rtl, target_real - real'(request.cwnd));
        fail("engine target");
      end
    end
    if (answer.alpha_valid) begin
      real fraction;
      real alpha_real;
      fraction = (request.dctcp_total_bytes == 0) ? 0.0 :
          real'(request.dctcp_ce_bytes) / real'(request.dctcp_total_bytes);
      alpha_real = real'(request.dctcp_alpha) / 65536.0 * 15.0 / 16.0 + fraction / 16.0;
      if (rabs(real'(answer.alpha) / 65536.0 - alpha_real) > 1.0 / 256.0) fail("engine alpha");
    end
  endtask

  // Connection start
  task automatic start(input cc_algo_e which, input int segment, input int rtt);
    step = "init";
    algo = which;
    smss = segment;
    mss = 16'(segment);
    init = 1'b1;
    m_cwnd = 10.0 * real'(segment);
    m_ssthresh = 4.3e9;
    m_credit = 0.0;
    m_wmax = 0.0;
    m_k_valid = 1'b0;
    m_epoch_valid = 1'b0;
    m_cnt_valid = 1'b0;
    m_alpha = 1.0;
    m_ce = 0.0;
    m_total = 0.0;
    m_window_end = 0.0;
    m_reduced = 1'b0;
    apply(1'b0);
    step = "rtt";
    rtt_valid = 1'b1;
    rtt_us = RTT_W'(rtt);
    m_srtt = real'(rtt);
    apply(1'b0);
  endtask

  // Congestion event with fast recovery, three duplicate ACKs, and a full ACK
  task automatic loss();
    real reduced;
    step = "loss";
    recovery_enter = 1'b1;
    flight = cong_in.cwnd;
    reduced = (algo == CC_CUBIC) ? BETA * real'(flight) : real'(flight) / 2.0;
    m_fast_conv = m_cwnd < m_wmax;
    m_event_cwnd = m_cwnd;
    if (m_fast_conv) count_fast_conv++;
    m_ssthresh = rmax(reduced, 2.0 * real'(smss));
    m_cwnd = m_ssthresh + 3.0 * real'(smss);
    m_credit = 0.0;
    m_k_valid = 1'b0;
    m_epoch_valid = 1'b0;
    m_cnt_valid = 1'b0;
    apply(1'b0);
    for (int i = 0; i < 3; i++) begin
      step = "inflate";
      dup_inflate = 1'b1;
      m_cwnd = m_cwnd + real'(smss);
      apply(1'b0);
    end
    step = "full ack";
    full_ack = 1'b1;
    acked = 32'(smss);
    m_cwnd = m_ssthresh;
    m_credit = 0.0;
    dctcp_model_ack(smss, 1'b0);
    apply(algo == CC_CUBIC);
  endtask

  // A DCTCP cut replaces the growth of its own ACK and holds from the next event
  task automatic cut();
    m_ssthresh = rmax(m_ack_cwnd * (1.0 - m_alpha / 2.0), 2.0 * real'(smss));
    m_cwnd = m_ssthresh;
    m_credit = 0.0;
    m_reduced = 1'b1;
    count_cuts++;
  endtask

  // DCTCP counting of one ACK in the model
  task automatic dctcp_model_ack(input int bytes, input bit marked);
    if (algo != CC_DCTCP) return;
    m_total = m_total + real'(bytes);
    if (marked) m_ce = m_ce + real'(bytes);
    if (real'(bytes) > m_window_end) begin
      real fraction;
      fraction = (m_total > 0.0) ? m_ce / m_total : 0.0;
      m_window_end = rmax(real'(flight) - real'(bytes), 0.0);
      // The cut of this ACK, if any, uses alpha from before the update
      if (marked) begin
        cut();
      end else begin
        m_reduced = 1'b0;
      end
      m_alpha = m_alpha * 15.0 / 16.0 + fraction / 16.0;
      m_ce = 0.0;
      m_total = 0.0;
      count_windows++;
      fraction_sum = fraction_sum + fraction;
      fraction_count++;
    end else begin
      m_window_end = m_window_end - real'(bytes);
      if (marked && !m_reduced) cut();
    end
  endtask

  // One ACK of new data, with the model step that RFC 9438 section 4 or RFC 5681 gives
  task automatic ack(input int bytes, input bit marked);
    longint tick;
    step = $sformatf("ack at %0d us", time_us);
    ack_new = 1'b1;
    acked = 32'(bytes);
    flight = cong_in.cwnd;
    now_us = TICK_W'(time_us);
    ece = marked;
    tick = time_us / 1024;
    m_ack_cwnd = m_cwnd;

    if (m_cwnd < m_ssthresh) begin
      m_cwnd = m_cwnd + rmin(real'(bytes), 2.0 * real'(smss));
    end else if (algo == CC_CUBIC && m_k_valid) begin
      longint elapsed;
      if (!m_epoch_valid) begin
        m_epoch_valid = 1'b1;
        m_epoch = tick;
        m_west = m_cwnd;
        m_est = 0.0;
        m_req_tick = -1;
      end
      elapsed = tick - m_epoch;
      m_est   = m_est + real'(bytes);
      if (m_est >= m_cwnd) begin
        m_west = m_west + 3.0 * (1.0 - BETA) / (1.0 + BETA) * real'(smss);
        m_est  = m_est - m_cwnd;
      end
      if (m_cnt_valid && m_wnow < m_west) begin
        count_friendly++;
        m_cwnd   = rmax(m_cwnd, m_west);
        m_credit = 0.0;
      end else begin
        m_credit = m_credit + real'(bytes);
        if (m_cnt_valid) begin
          count_cubic_growth++;
          if (m_credit >= m_cnt) begin
            m_cwnd   = m_cwnd + real'(smss);
            m_credit = m_credit - m_cnt;
          end
        end else if (m_credit >= m_cwnd) begin
          m_credit = m_credit - m_cwnd;
          m_cwnd   = m_cwnd + real'(smss);
        end
      end
      if (real'(elapsed) * TICK_S < m_k) count_concave++;
      else count_convex++;
      if (elapsed != m_req_tick) m_req_tick = elapsed;
    end else begin
      m_credit = m_credit + real'(bytes);
      if (m_credit >= m_cwnd) begin
        m_credit = m_credit - m_cwnd;
        m_cwnd   = m_cwnd + real'(smss);
      end
    end
    dctcp_model_ack(bytes, marked);
    rule_check = algo == CC_CUBIC && cong_in.cwnd >= cong_in.ssthresh &&
        cong_in.cubic_k_valid && cong_in.cubic_epoch_valid && cong_in.cubic_cnt_valid;
    if (rule_check) expected_cwnd = cubic_rule(cong_in, bytes);
    apply(1'b0);
    // One byte of slack covers the rounding of 17/32 MSS
    if (rule_check && (longint'(last_written.cwnd) > expected_cwnd + 1 ||
                       longint'(last_written.cwnd) < expected_cwnd - 1)) begin
      $display("cwnd %0d, rule gives %0d", last_written.cwnd, expected_cwnd);
      fail("CUBIC growth rule");
    end
  endtask

  // The congestion avoidance rule of the specification applied to one bank
  // value, with alpha_cubic at its specified 17/32
  function automatic longint cubic_rule(input cong_t bank, input int bytes);
    longint west;
    longint est;
    west = longint'(bank.cubic_west);
    est  = longint'(bank.cubic_est_bytes) + bytes;
    if (est >= longint'(bank.cwnd)) west = west + (longint'(smss) * 17) / 32;
    if (longint'(bank.cubic_wnow) < west) return (west > longint'(bank.cwnd)) ? west : bank.cwnd;
    if (longint'(bank.bytes_acked) + bytes >= longint'(bank.cubic_cnt))
      return longint'(bank.cwnd) + smss;
    return longint'(bank.cwnd);
  endfunction

  // Acknowledge a cwnd of full segments spread over one RTT
  task automatic round(input int rtt, input int mark_every);
    int segments;
    int spacing;
    segments = int'(cong_in.cwnd) / smss;
    if (segments < 1) segments = 1;
    spacing = rtt / segments;
    if (spacing < 1) spacing = 1;
    for (int i = 0; i < segments; i++) begin
      time_us = time_us + spacing;
      count_acks++;
      ack(smss, mark_every > 0 && (count_acks % mark_every) == 0);
    end
  endtask

  task automatic run_for(input int rtt, input longint duration_us, input int mark_every);
    longint stop;
    stop = time_us + duration_us;
    while (time_us < stop) round(rtt, mark_every);
  endtask

  string test;
  cong_t last_written;
  bit rule_check;
  longint expected_cwnd;
  cong_t pending[$];
  real   wmax_before;
  int    growth_before;

  initial begin
    cfg = '0;
    cfg.rto_min_us = 24'd1_000;
    cfg.rto_max_us = 24'd4_000_000;
    cong_in = '0;
    side_valid = 1'b0;
    side_cong = '0;
    now_us = '0;
    clear_inputs();
    errors = 0;
    count_concave = 0;
    count_convex = 0;
    count_friendly = 0;
    count_cubic_growth = 0;
    count_fast_conv = 0;
    count_cuts = 0;
    count_windows = 0;
    count_k = 0;
    count_target = 0;
    count_acks = 0;
    time_us = 1_000_000;
    if (!$value$plusargs("test=%s", test)) test = "cubic";
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    if (test == "cubic") begin
      // Slow start, a loss, then concave and convex growth around W_max
      start(CC_CUBIC, 1448, 20_000);
      while (cong_in.cwnd < 120 * 1448) round(20_000, 0);
      loss();
      wmax_before = m_wmax;
      run_for(20_000, longint'(m_k * 1.0e6) + 3_000_000, 0);
      if (count_concave < 1000 || count_convex < 1000) fail("concave or convex region not reached");
      if (real'(cong_in.cwnd) < wmax_before * 1.1) fail("no convex growth past W_max");

      // A loss above W_max, another one before the plateau, which must take fast convergence
      loss();
      run_for(20_000, 1_000_000, 0);
      loss();
      if (count_fast_conv != 1) fail("fast convergence not taken exactly once");
      run_for(20_000, 2_000_000, 0);

      // Long RTT and a large window, where the cubic curve outruns W_est
      start(CC_CUBIC, 1448, 100_000);
      growth_before = count_cubic_growth;
      while (cong_in.cwnd < 1000 * 1448) round(100_000, 0);
      loss();
      run_for(100_000, longint'(m_k * 1.0e6) + 1_000_000, 0);
      if (count_cubic_growth - growth_before < 50000)
        fail("too few ACKs grew cwnd along the cubic curve");

      // Short RTT and a small window: Reno-friendly region
      start(CC_CUBIC, 1448, 1_000);
      while (cong_in.cwnd < 40 * 1448) round(1_000, 0);
      loss();
      run_for(1_000, 2_000_000, 0);
      if (count_friendly < 1000) fail("Reno-friendly region not reached");
      if (count_target < 1000) fail("too few target results");
      $display(
          "K %0d, targets %0d, concave %0d, convex %0d, cubic %0d, friendly %0d, fast conv %0d",
          count_k, count_target, count_concave, count_convex, count_cubic_growth, count_friendly,
          count_fast_conv);
    end else if (test == "dctcp") begin
      // CE on one byte in four, then on one in two. Alpha settles at the mean
      // marked fraction of the windows, which lies above the byte fraction
      // because a window after a cut is shorter (about 0.28 for one in four).
      start(CC_DCTCP, 1448, 100);
      while (cong_in.cwnd < 100 * 1448) round(100, 0);
      run_for(100, 20_000, 4);
      fraction_sum = 0.0;
      fraction_count = 0;
      run_for(100, 20_000, 4);
      $display("one in four: window mean %0.4f, model alpha %0.4f", fraction_sum / fraction_count,
               m_alpha);
      if (fraction_sum / fraction_count < 0.25 || fraction_sum / fraction_count > 0.32)
        fail("mean marked fraction of the windows off one in four");
      if (rabs(m_alpha - fraction_sum / fraction_count) > 0.03)
        fail("model alpha did not settle near the marked fraction");
      if (rabs(real'(cong_in.dctcp_alpha) / 65536.0 - fraction_sum / fraction_count) > 0.03)
        fail("alpha not near the marked fraction");
      run_for(100, 20_000, 2);
      fraction_sum = 0.0;
      fraction_count = 0;
      run_for(100, 20_000, 2);
      if (rabs(real'(cong_in.dctcp_alpha) / 65536.0 - 0.5) > 0.03) begin
        $display("alpha %0.4f, model %0.4f, cwnd %0d", real'(cong_in.dctcp_alpha) / 65536.0,
                 m_alpha, cong_in.cwnd);
        fail("alpha not near 1/2");
      end
      if (count_cuts < 100 || count_windows < 100) fail("too few windows or cuts");
      $display("windows %0d, cuts %0d, alpha %0.4f (model %0.4f)", count_windows, count_cuts,
               real'(cong_in.dctcp_alpha) / 65536.0, m_alpha);
    end else if (test == "engines") begin
      // Back-to-back random requests, one per cycle, each result against real arithmetic
      fork
        begin
          for (int i = 0; i < ENGINE_REQUESTS; i++) begin
            cong_t request;
            int kind;
            request = '0;
            request.cc_mss = 16'($urandom_range(536, 9000));
            kind = $urandom_range(0, 2);
            request.cubic_req_k = kind == 0;
            request.cubic_req_target = kind == 1;
            request.dctcp_req_alpha = kind == 2;
            request.cubic_gen = 4'($urandom_range(0, 15));
            request.cubic_fast_conv = $urandom_range(0, 1) == 1;
            request.cwnd = 32'($urandom_range(2 * int'(request.cc_mss), 1_000_000_000));
            request.cubic_wmax = 32'($urandom_range(0, 2_000_000_000));
            request.ssthresh = 32'($urandom_range(0, 2_000_000_000));
            if (kind == 0) begin
              // Keep K below its 65,535-tick ceiling
              longint limit;
              limit = longint'(0.4 * real'(request.cc_mss) * 200_000.0);
              if (longint'(request.cubic_wmax) - longint'(request.ssthresh) > limit)
                request.ssthresh = 32'(longint'(request.cubic_wmax) - limit);
            end
            request.cubic_k = 16'($urandom_range(0, 30_000));
            request.cubic_req_tick = 16'($urandom_range(0, 30_000));
            request.srtt_us8 = 24'($urandom_range(0, 2_000_000));
            request.cubic_wmax = (kind == 1) ? 32'($urandom_range(0, 1_000_000_000)) :
                request.cubic_wmax;
            request.dctcp_alpha = 16'($urandom);
            request.dctcp_total_bytes = 32'($urandom_range(0, 100_000_000));
            request.dctcp_ce_bytes = 32'($urandom_range(0, int'(request.dctcp_total_bytes)));
            pending.push_back(request);
            @(posedge clk);
            side_valid <= 1'b1;
            side_cong  <= request;
          end
          @(posedge clk);
          side_valid <= 1'b0;
        end
        begin
          int checked;
          checked = 0;
          while (checked < ENGINE_REQUESTS) begin
            @(negedge clk);
            if (side_out_valid) begin
              if (pending.size() == 0) fail("result without request");
              check_engine(pending.pop_front(), side_result);
              checked++;
            end
          end
        end
      join
      $display("engine results %0d, K %0d, targets %0d", ENGINE_REQUESTS, count_k, count_target);

      // DCTCP cut: never below cwnd × (1 - alpha / 2), and above it by less than
      // cwnd / 512 plus 8 bytes
      step = "dctcp cut";
      for (int i = 0; i < ENGINE_REQUESTS; i++) begin
        real exact;
        check_cwnd = (i < 4) ? 32'hFFFF_FFFF >> (31 * (i % 2)) : 32'($urandom);
        check_alpha = (i < 2) ? 16'hFFFF : (i < 4) ? 16'h0000 : 16'($urandom);
        #1;
        exact = real'(check_cwnd) * (1.0 - real'(check_alpha) / 65536.0 / 2.0);
        if (real'(check_window) < exact - 1.0e-6 ||
            real'(check_window) >= exact + real'(check_cwnd) / 512.0 + 8.0) begin
          $display("cwnd %0d alpha %0d: window %0d, exact %0.1f", check_cwnd, check_alpha,
                   check_window, exact);
          fail("DCTCP cut");
        end
      end
    end else begin
      fail("unknown test");
    end

    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule

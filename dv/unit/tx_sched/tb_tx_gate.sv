// Testbench of bmj_tx_gate: verdicts checked against exact wire times in picoseconds
module tb_tx_gate;

  localparam int CYCLE_PS = 2083;
  localparam int LOOK_NS = 17;
  localparam int GIVEUP_NS = 5;
  localparam int LANE_ALLOW_NS = 8;
  localparam int EPISODES = 20000;
  // The verdict follows a new candidate by one edge, and a new wire free time by two
  localparam int SETTLE = 2;

  logic clk;
  logic rst_n;
  logic [63:0] time_ns;
  longint time_ps;
  logic next_valid;
  logic [39:0] next_ns;
  logic after_valid;
  logic [39:0] after_ns;
  logic [55:0] wire_free;
  logic cand_valid;
  logic [7:0] cand_tag;
  logic [15:0] cand_len;
  logic cand_lane;
  logic cand_paced;
  logic [39:0] cand_start;
  logic at_start;
  logic early_ok;
  logic lane_ok;
  logic given_up;

  bmj_tx_gate #(
      .LOOK_NS      (LOOK_NS),
      .GIVEUP_NS    (GIVEUP_NS),
      .LANE_ALLOW_NS(LANE_ALLOW_NS),
      .TAG_W        (8)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_time_ns      (time_ns),
      .i_next_valid   (next_valid),
      .i_next_ns      (next_ns),
      .i_after_valid  (after_valid),
      .i_after_ns     (after_ns),
      .i_wire_free    (wire_free),
      .i_cand_valid   (cand_valid),
      .i_cand_tag     (cand_tag),
      .i_cand_wire_q16(32'((cand_len + 16'd24) * 32'd5243)),
      .i_cand_lane    (cand_lane),
      .i_cand_paced   (cand_paced),
      .i_cand_start_ns(cand_start),
      .o_at_start     (at_start),
      .o_early_ok     (early_ok),
      .o_lane_ok      (lane_ok),
      .o_given_up     (given_up)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int age;
  int start_checks;
  int start_live_checks;
  int giveup_checks;
  int fit_checks;
  int fit_live_checks;
  int lane_checks;
  int lane_live_checks;

  task automatic fail(input string what);
    $display("TEST FAILED: %s (time %0d ps)", what, time_ps);
    $fatal(1, "TEST FAILED");
  endtask

  // Reference verdicts. The gate sees the time up to two cycles before the
  // edge, so a verdict must hold for the time two cycles back and must be
  // given once it holds for that time.
  task automatic check_edge();
    longint wire_ps;
    longint free_ps;
    longint limit_ps;
    longint early_begin;
    longint late_begin;
    bit limit_valid;
    bit own_next;
    wire_ps = longint'(cand_len + 24) * 80;
    free_ps = (longint'(wire_free) * 1000) >>> 16;
    own_next = next_valid && !cand_lane && next_ns == cand_start;
    limit_valid = own_next ? after_valid : next_valid;
    limit_ps = longint'(own_next ? after_ns : next_ns) * 1000;
    early_begin = time_ps - 3 * CYCLE_PS + longint'(LOOK_NS) * 1000;
    late_begin = time_ps + longint'(LOOK_NS + 1) * 1000;
    if (age < SETTLE || !cand_valid) begin
      if (age >= 1 && !cand_valid && (at_start || early_ok || lane_ok || given_up))
        fail("verdict with no candidate");
      return;
    end
    if (cand_lane) begin
      if (at_start || early_ok || given_up) fail("lane frame given a booked verdict");
      if (lane_ok && next_valid) begin
        lane_checks++;
        if ((early_begin > free_ps ? early_begin : free_ps) + wire_ps - longint'(next_ns) * 1000 >
            longint'(LANE_ALLOW_NS) * 1000)
          fail("lane frame started past its allowance");
      end
      if (!next_valid || (late_begin > free_ps ? late_begin : free_ps) + wire_ps + 1000 -
          longint'(next_ns) * 1000 <= longint'(LANE_ALLOW_NS) * 1000) begin
        lane_live_checks++;
        if (!lane_ok) fail("lane frame held within its allowance");
      end
      return;
    end
    if (lane_ok) fail("booked frame given a lane verdict");
    if (at_start) begin
      start_checks++;
      if (time_ps + longint'(LOOK_NS) * 1000 < longint'(cand_start) * 1000)
        fail("frame started before its booking");
    end
    if (time_ps - 2 * CYCLE_PS + longint'(LOOK_NS) * 1000 >= longint'(cand_start) * 1000) begin
      start_live_checks++;
      if (!at_start) fail("frame held past its booked start");
    end
    if (given_up && time_ps < longint'(cand_start + GIVEUP_NS) * 1000) fail("booking given up early");
    if (time_ps - 2 * CYCLE_PS > longint'(cand_start + GIVEUP_NS + 1) * 1000) begin
      giveup_checks++;
      if (!given_up) fail("booking kept past the give-up wait");
    end
    if (cand_paced) begin
      if (early_ok) fail("paced frame let go early");
      return;
    end
    if (early_ok && limit_valid) begin
      fit_checks++;
      if ((early_begin > free_ps ? early_begin : free_ps) + wire_ps > limit_ps)
        fail($sformatf("early frame of %0d bytes would run past the booking at %0d ns", cand_len,
                       limit_ps / 1000));
    end
    if (!limit_valid || (late_begin > free_ps ? late_begin : free_ps) + wire_ps + 1000 <= limit_ps)
    begin
      fit_live_checks++;
      if (!early_ok) fail($sformatf("early frame of %0d bytes held though it fits", cand_len));
    end
  endtask

  // The age counts the edges over which every input but the time held still
  logic [200:0] inputs_prev;
  logic [200:0] inputs_now;

  assign inputs_now = {cand_valid, cand_tag, cand_len, cand_lane, cand_paced, cand_start, next_valid,
                       next_ns, after_valid, after_ns, wire_free[55:16]};

  always @(posedge clk) begin
    if (inputs_now != inputs_prev) age = 0;
    else age++;
    inputs_prev = inputs_now;
    time_ps <= time_ps + CYCLE_PS;
    time_ns <= 64'((time_ps + CYCLE_PS) / 1000);
    if (rst_n) check_edge();
  end

  task automatic new_inputs();
    longint base;
    base = longint'(time_ns);
    cand_valid <= ($urandom_range(0, 9) != 0);
    cand_tag <= 8'($urandom);
    cand_lane <= ($urandom_range(0, 3) == 0);
    cand_paced <= $urandom_range(0, 1);
    cand_len <= 16'($urandom_range(60, 1514));
    cand_start <= 40'(base + $urandom_range(0, 300) - 60);
    next_valid <= ($urandom_range(0, 5) != 0);
    next_ns <= 40'(base + $urandom_range(0, 300) - 20);
    after_valid <= ($urandom_range(0, 2) != 0);
    after_ns <= 40'(base + $urandom_range(0, 600));
    wire_free <= {40'(base + $urandom_range(0, 200) - 40), 16'($urandom)};
  endtask

  initial begin
    rst_n = 1'b0;
    time_ps = 1_000_000;
    time_ns = 64'd1000;
    cand_valid = 1'b0;
    cand_tag = '0;
    cand_len = '0;
    cand_lane = 1'b0;
    cand_paced = 1'b0;
    cand_start = '0;
    next_valid = 1'b0;
    next_ns = '0;
    after_valid = 1'b0;
    after_ns = '0;
    wire_free = '0;
    age = 0;
    inputs_prev = '0;
    start_checks = 0;
    start_live_checks = 0;
    giveup_checks = 0;
    fit_checks = 0;
    fit_live_checks = 0;
    lane_checks = 0;
    lane_live_checks = 0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    for (int episode = 0; episode < EPISODES; episode++) begin
      @(posedge clk);
      new_inputs();
      // Half the episodes put the own booking first, to test the exclusion
      @(posedge clk);
      if ($urandom_range(0, 1) == 0) next_ns <= cand_start;
      repeat ($urandom_range(1, 120)) @(posedge clk);
    end
    $display("booked: %0d starts checked not early, %0d cycles checked not held, %0d checked given up",
             start_checks, start_live_checks, giveup_checks);
    $display("early: %0d starts checked to fit, %0d cycles checked not held", fit_checks,
             fit_live_checks);
    $display("lane: %0d starts checked within the allowance, %0d cycles checked not held", lane_checks,
             lane_live_checks);
    if (start_checks < 1000 || start_live_checks < 1000 || giveup_checks < 1000 || fit_checks < 1000 ||
        fit_live_checks < 1000 || lane_checks < 300 || lane_live_checks < 300)
      fail("too few checks of some kind");
    $display("TEST PASSED");
    $finish;
  end

endmodule

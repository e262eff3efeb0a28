// Testbench of bmj_tx_gate: start verdicts checked against exact wire times in picoseconds
module tb_tx_gate;

  localparam int CYCLE_PS = 2083;
  localparam int GUARD_NS = 8;
  localparam int EPISODES = 20000;
  localparam int SETTLE = 8;

  logic clk;
  logic rst_n;
  logic [63:0] time_ns;
  longint time_ps;
  logic next_valid;
  logic [39:0] next_ns;
  logic cand_valid;
  logic [15:0] cand_len;
  logic cand_paced;
  logic [39:0] cand_depart;
  logic start_ok;

  bmj_tx_gate #(
      .GUARD_NS(GUARD_NS)
  ) dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_time_ns        (time_ns),
      .i_next_resv_valid(next_valid),
      .i_next_resv_ns   (next_ns),
      .i_cand_valid     (cand_valid),
      .i_cand_len       (cand_len),
      .i_cand_paced     (cand_paced),
      .i_cand_depart_ns (cand_depart),
      .o_start_ok       (start_ok)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int cand_age;
  int next_age;
  int paced_early_checks;
  int paced_late_checks;
  int fit_checks;
  int fit_live_checks;
  int starts_seen;

  task automatic fail(input string what);
    $display("TEST FAILED: %s (time %0d ps)", what, time_ps);
    $fatal(1, "TEST FAILED");
  endtask

  // The verdict seen at an edge is acted on at that edge, and the mux starts
  // the frame within one more cycle
  task automatic check_edge();
    longint wire_ps;
    longint next_ps;
    wire_ps = longint'(cand_len + 24) * 80;
    next_ps = longint'(next_ns) * 1000;
    if (start_ok) starts_seen++;
    // At age 0 the verdict still belongs to the previous candidate
    if (cand_age < SETTLE || !cand_valid) begin
      if (start_ok && cand_age >= 1 && cand_age < 5) fail("start permitted for a candidate just changed");
      if (start_ok && cand_age >= 1 && !cand_valid) fail("start permitted with no candidate");
      return;
    end
    if (cand_paced) begin
      if (start_ok) begin
        paced_early_checks++;
        if (longint'(time_ns) < longint'(cand_depart)) fail("paced frame permitted before its departure");
      end
      if (time_ps >= longint'(cand_depart) * 1000 + 3 * CYCLE_PS) begin
        paced_late_checks++;
        if (!start_ok) fail("paced frame held past its departure");
      end
    end else if (next_age >= SETTLE) begin
      if (start_ok && next_valid) begin
        fit_checks++;
        if (time_ps + CYCLE_PS + wire_ps > next_ps)
          fail($sformatf("unpaced frame of %0d bytes would run past the booking at %0d ns", cand_len,
                         next_ns));
      end
      if (!next_valid || time_ps + wire_ps + (GUARD_NS + 2) * 1000 + 3 * CYCLE_PS <= next_ps) begin
        fit_live_checks++;
        if (!start_ok) fail($sformatf("unpaced frame of %0d bytes held though it fits before %0d ns",
                                      cand_len, next_ns));
      end
    end
  endtask

  // Ages count the edges over which the inputs held still
  logic [57:0] cand_prev;
  logic [40:0] next_prev;

  always @(posedge clk) begin
    if ({cand_valid, cand_len, cand_paced, cand_depart} != cand_prev) cand_age = 0;
    else cand_age++;
    if ({next_valid, next_ns} != next_prev) next_age = 0;
    else next_age++;
    cand_prev = {cand_valid, cand_len, cand_paced, cand_depart};
    next_prev = {next_valid, next_ns};
    time_ps <= time_ps + CYCLE_PS;
    time_ns <= 64'((time_ps + CYCLE_PS) / 1000);
    if (rst_n) check_edge();
  end

  task automatic new_candidate();
    cand_valid <= ($urandom_range(0, 9) != 0);
    cand_paced <= $urandom_range(0, 1);
    cand_len <= 16'($urandom_range(60, 1514));
    cand_depart <= 40'(longint'(time_ns) + $urandom_range(0, 400) - 50);
  endtask

  task automatic new_next();
    next_valid <= ($urandom_range(0, 5) != 0);
    next_ns <= 40'(longint'(time_ns) + $urandom_range(0, 700));
  endtask

  initial begin
    rst_n = 1'b0;
    time_ps = 1_000_000;
    time_ns = 64'd1000;
    cand_valid = 1'b0;
    cand_len = '0;
    cand_paced = 1'b0;
    cand_depart = '0;
    next_valid = 1'b0;
    next_ns = '0;
    cand_age = 0;
    next_age = 0;
    cand_prev = '0;
    next_prev = '0;
    paced_early_checks = 0;
    paced_late_checks = 0;
    fit_checks = 0;
    fit_live_checks = 0;
    starts_seen = 0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    for (int episode = 0; episode < EPISODES; episode++) begin
      @(posedge clk);
      new_candidate();
      if ($urandom_range(0, 2) == 0) new_next();
      repeat ($urandom_range(1, 120)) begin
        @(posedge clk);
        if ($urandom_range(0, 199) == 0) new_next();
      end
    end
    $display("paced: %0d permits checked not early, %0d cycles checked not late", paced_early_checks,
             paced_late_checks);
    $display("unpaced: %0d permits checked to fit, %0d cycles checked not held", fit_checks,
             fit_live_checks);
    if (paced_early_checks < 1000 || paced_late_checks < 1000 || fit_checks < 1000 ||
        fit_live_checks < 1000)
      fail("too few checks of some kind");
    $display("TEST PASSED");
    $finish;
  end

endmodule

// Random drive of the bmj_timer_release formal harness
module tb_timer_release_formal;
  import bmj_pkg::*;

  localparam int N_REC = 4;
  localparam int REC_W = $clog2(N_REC);
  localparam int CYCLES = 100000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [63:0] time_ns = 64'd5000;
  logic start = 1'b0;
  logic [REC_W-1:0] next_rec = '0;
  logic add_plan = 1'b0;
  logic add_valid = 1'b0;
  logic [REC_W-1:0] add_rec = '0;
  logic [TICK_W-1:0] add_tick = '0;
  logic [5:0] add_bin = '0;
  logic [GEN_W-1:0] add_gen = '0;
  logic [INC_W-1:0] add_inc = '0;
  logic exp_ready = 1'b0;

  always #1 clk = !clk;

  bmj_timer_release_formal #(
      .N_REC(N_REC),
      .TICK_SMALL_W(TICK_W),
      .TIME_W(64)
  ) u_formal (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_time_ns  (time_ns),
      .i_start    (start),
      .i_next_rec (next_rec),
      .i_add_valid(add_valid),
      .i_add_rec  (add_rec),
      .i_add_tick (add_tick),
      .i_add_bin  (add_bin),
      .i_add_gen  (add_gen),
      .i_add_inc  (add_inc),
      .i_exp_ready(exp_ready)
  );

  // Stimulus
  // Time moves a few ns a cycle with an occasional jump of several ticks. Each
  // add is announced by its record a cycle ahead, and goes ahead only while one
  // of its two entries is free, which the release stage's query tells us. The
  // tick lies at most one ahead.
  initial begin
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      logic [REC_W-1:0] rec;
      @(negedge clk);
      rst_n <= 1'b1;
      time_ns <= time_ns + 64'($urandom_range(
          12
      )) + (($urandom_range(
          999
      ) == 0) ? 64'd4000 : 64'd0);
      start <= !u_formal.sweeping && !u_formal.started_r && !start && rst_n;

      rec = REC_W'($urandom_range(N_REC - 1));
      add_valid <= add_plan && u_formal.started_r && !start && !u_formal.query_full;
      add_rec <= next_rec;
      add_plan <= ($urandom_range(99) < 20);
      next_rec <= rec;
      case ($urandom_range(
          9
      ))
        0, 1, 2: add_tick <= u_formal.rel_tick + 1'b1;
        3:
        add_tick <= u_formal.rel_tick - ((u_formal.rel_tick > 3) ? TICK_W'($urandom_range(3)) : '0);
        default: add_tick <= u_formal.rel_tick;
      endcase
      add_bin   <= 6'($urandom_range(RELEASE_BINS - 2));
      add_gen   <= GEN_W'($urandom());
      add_inc   <= INC_W'($urandom());
      exp_ready <= ($urandom_range(99) < 80);
    end
    $display("%0d adds, %0d expiries, %0d late pops", adds, fires, late_pops);
    if (adds < 1000 || fires < 1000 || late_pops < 100) begin
      $fatal(1, "weak stimulus");
    end
    $display("TEST PASSED");
    $finish;
  end

  // Reach of the checks
  int adds = 0;
  int fires = 0;
  int late_pops = 0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      adds <= adds + int'(add_valid);
      fires <= fires + int'(u_formal.fire);
      late_pops <= late_pops + int'(u_formal.pop && u_formal.u_rel.pop_late);
    end
  end

endmodule

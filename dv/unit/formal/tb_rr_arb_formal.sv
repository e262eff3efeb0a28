// Random drive of the bmj_rr_arb formal harness
module tb_rr_arb_formal;

  localparam int N = 4;
  localparam int CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [N-1:0] req = '0;
  logic advance = 1'b0;
  int longest_wait = 0;

  always #1 clk = !clk;

  bmj_rr_arb_formal #(
      .N(N)
  ) u_formal (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_req    (req),
      .i_advance(advance)
  );

  // Stimulus
  // Requests are sticky most of the time so that long waits occur.
  initial begin
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      rst_n <= (cycle != 0) && ($urandom_range(4999) != 0);
      for (int i = 0; i < N; i++) begin
        if ($urandom_range(99) < 10) begin
          req[i] <= !req[i];
        end
      end
      advance <= ($urandom_range(99) < 70);
    end
    if (longest_wait != N - 1) begin
      $fatal(1, "longest wait %0d grants, expected %0d to be reached", longest_wait, N - 1);
    end
    $display("longest wait %0d grants", longest_wait);
    $display("TEST PASSED");
    $finish;
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < N; i++) begin
      if (rst_n && int'(u_formal.wait_r[i]) > longest_wait) begin
        longest_wait <= int'(u_formal.wait_r[i]);
      end
    end
  end

endmodule

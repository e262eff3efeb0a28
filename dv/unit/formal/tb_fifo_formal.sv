// Random drive of the bmj_fifo formal harness
module tb_fifo_formal;

  localparam int CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic valid = 1'b0;
  logic ready = 1'b0;
  int   pushes = 0;
  int   pops = 0;
  int   full_cycles = 0;
  logic held_r = 1'b0;

  always #1 clk = !clk;

  bmj_fifo_formal u_formal (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(valid),
      .i_ready(ready)
  );

  // Stimulus
  // A word offered to a full FIFO stays offered, as the FIFO's own check asks.
  initial begin
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      rst_n <= (cycle != 0) && ($urandom_range(999) != 0);
      if (!held_r) begin
        valid <= ($urandom_range(99) < 60);
      end
      ready <= ($urandom_range(99) < ((cycle / 5000) % 2 == 0 ? 30 : 70));
    end
    if (pushes < 1000 || pops < 1000 || full_cycles < 100) begin
      $fatal(1, "weak stimulus: %0d pushes, %0d pops, %0d full cycles", pushes, pops, full_cycles);
    end
    $display("%0d pushes, %0d pops, %0d full cycles", pushes, pops, full_cycles);
    $display("TEST PASSED");
    $finish;
  end

  always_ff @(posedge clk) begin
    held_r <= rst_n && valid && !u_formal.ready;
    if (rst_n) begin
      pushes <= pushes + int'(u_formal.push);
      pops <= pops + int'(u_formal.pop);
      full_cycles <= full_cycles + int'(!u_formal.ready);
    end
  end

endmodule

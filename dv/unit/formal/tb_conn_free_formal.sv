// Random drive of the bmj_conn_free formal harness
module tb_conn_free_formal;
  import bmj_pkg::*;

  localparam int N_CONN = 4;
  localparam int ID_W = width_of(N_CONN);
  localparam int CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic give = 1'b0;
  logic [ID_W-1:0] give_id = '0;
  logic take = 1'b0;
  int pops = 0;
  int returns = 0;
  int empty_cycles = 0;

  always #1 clk = !clk;

  bmj_conn_free_formal #(
      .N_CONN(N_CONN)
  ) u_formal (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_return   (give),
      .i_return_id(give_id),
      .i_pop      (take)
  );

  // Stimulus
  // Phases lean towards pops or returns, so the list runs empty and full.
  initial begin
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      rst_n <= (cycle != 0) && ($urandom_range(9999) != 0);
      take <= ($urandom_range(99) < ((cycle / 3000) % 2 == 0 ? 70 : 30));
      give <= ($urandom_range(99) < 60);
      give_id <= ID_W'($urandom_range(N_CONN - 1));
    end
    if (pops < 10000 || returns < 10000 || empty_cycles < 1000) begin
      $fatal(1, "weak stimulus: %0d pops, %0d returns, %0d empty cycles", pops, returns,
             empty_cycles);
    end
    $display("%0d pops, %0d returns, %0d empty cycles", pops, returns, empty_cycles);
    $display("TEST PASSED");
    $finish;
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      pops <= pops + int'(u_formal.pop);
      returns <= returns + int'(u_formal.give_back);
      empty_cycles <= empty_cycles + int'(u_formal.init_done && u_formal.count == '0);
    end
  end

endmodule

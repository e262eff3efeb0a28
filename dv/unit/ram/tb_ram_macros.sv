// Testbench for the fakeregfile mapping of bmj_ram_1r1w and bmj_fifo
//
// Built with BMJ_RAM_MACROS and the macro models, so every instance whose size
// is past 4,096 bits runs on tiles. The shapes cover each tile size, a partial
// last row and column, both output options, staged tile inputs over several
// blocks of tiles and one array that stays behavioural.
module tb_ram_macros;

  localparam int CYCLES = 40000;

  logic clk = 1'b0;
  logic rst_n;
  logic run;
  always #1 clk = !clk;

  int errors[8];
  int checks[8];

  tb_ram_check #(
      .WIDTH  (70),
      .DEPTH  (300),
      .OUT_REG(0)
  ) u_deep (
      .i_clk   (clk),
      .i_run   (run),
      .o_errors(errors[0]),
      .o_checks(checks[0])
  );

  tb_ram_check #(
      .WIDTH  (100),
      .DEPTH  (64),
      .OUT_REG(1)
  ) u_mid (
      .i_clk   (clk),
      .i_run   (run),
      .o_errors(errors[1]),
      .o_checks(checks[1])
  );

  tb_ram_check #(
      .WIDTH  (130),
      .DEPTH  (32),
      .OUT_REG(0)
  ) u_shallow (
      .i_clk   (clk),
      .i_run   (run),
      .o_errors(errors[2]),
      .o_checks(checks[2])
  );

  tb_ram_check #(
      .WIDTH  (64),
      .DEPTH  (256),
      .OUT_REG(1)
  ) u_exact (
      .i_clk   (clk),
      .i_run   (run),
      .o_errors(errors[3]),
      .o_checks(checks[3])
  );

  tb_ram_check #(
      .WIDTH  (8),
      .DEPTH  (16),
      .OUT_REG(0)
  ) u_small (
      .i_clk   (clk),
      .i_run   (run),
      .o_errors(errors[4]),
      .o_checks(checks[4])
  );

  tb_ram_check #(
      .WIDTH  (300),
      .DEPTH  (2100),
      .OUT_REG(1)
  ) u_grouped (
      .i_clk   (clk),
      .i_run   (run),
      .o_errors(errors[7]),
      .o_checks(checks[7])
  );

  tb_fifo_check #(
      .WIDTH(200),
      .DEPTH(32)
  ) u_fifo_ram (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_errors(errors[5]),
      .o_checks(checks[5])
  );

  tb_fifo_check #(
      .WIDTH(966),
      .DEPTH(16)
  ) u_fifo_wide (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_errors(errors[6]),
      .o_checks(checks[6])
  );

  // The deep array must sit on three rows of tiles, and the staged one on 17 rows
  // and five columns, in partial blocks of rows, columns and data rows
  initial begin
    if (($bits(u_deep.dut.g_tiles.rd_rows_r) != 3) || ($bits(u_grouped.dut.g_tiles.rd_rows_r) != 17) ||
        (u_grouped.dut.g_tiles.COLUMNS != 5) || (u_grouped.dut.g_tiles.ROW_BLOCKS != 5) ||
        (u_grouped.dut.g_tiles.COLUMN_BLOCKS != 2) || (u_grouped.dut.g_tiles.DATA_GROUPS != 2)) begin
      $display("TEST FAILED");
      $fatal(1, "bmj_ram_1r1w did not map to tiles");
    end
  end

  initial begin
    int total_errors;
    rst_n = 0;
    run   = 0;
    repeat (5) @(posedge clk);
    rst_n = 1;
    run   = 1;
    repeat (CYCLES) @(posedge clk);
    total_errors = 0;
    for (int index = 0; index < 8; index++) begin
      $display("check %0d: %0d compares, %0d errors", index, checks[index], errors[index]);
      total_errors += errors[index];
      if (checks[index] < CYCLES / 4) begin
        $display("TEST FAILED");
        $fatal(1, "check %0d compared too few cycles", index);
      end
    end
    if (total_errors != 0) begin
      $display("TEST FAILED");
      $fatal(1, "%0d mismatches", total_errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

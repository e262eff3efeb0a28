// Testbench for the fakeregfile mapping of bmj_ram_1r1w and bmj_fifo
//
// Built with BMJ_RAM_MACROS and the macro models, so every instance whose size
// is past 4,096 bits runs on tiles or, where no tile shape is half full, on
// flops. The shapes cover each tile size, every packed shape of the large
// build, partial last rows and columns, both output options, staged tile
// inputs over several blocks of tiles and one array that stays behavioural.
module tb_ram_macros;

  localparam int CYCLES = 100000;
  localparam int CHECKS = 21;

  logic clk = 1'b0;
  logic rst_n;
  logic run;
  always #1 clk = !clk;

  int errors[CHECKS];
  int checks[CHECKS];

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
      .o_errors(errors[5]),
      .o_checks(checks[5])
  );

  tb_ram_check #(
      .WIDTH  (1),
      .DEPTH  (16384),
      .OUT_REG(0)
  ) u_bit (
      .i_clk   (clk),
      .i_run   (run),
      .o_errors(errors[6]),
      .o_checks(checks[6])
  );

  tb_ram_check #(
      .WIDTH  (15),
      .DEPTH  (16384),
      .OUT_REG(0)
  ) u_link (
      .i_clk   (clk),
      .i_run   (run),
      .o_errors(errors[7]),
      .o_checks(checks[7])
  );

  tb_ram_check #(
      .WIDTH  (15),
      .DEPTH  (16384),
      .OUT_REG(1)
  ) u_link_staged (
      .i_clk   (clk),
      .i_run   (run),
      .o_errors(errors[8]),
      .o_checks(checks[8])
  );

  tb_ram_check #(
      .WIDTH  (15),
      .DEPTH  (32768),
      .OUT_REG(0)
  ) u_next (
      .i_clk   (clk),
      .i_run   (run),
      .o_errors(errors[9]),
      .o_checks(checks[9])
  );

  tb_ram_check #(
      .WIDTH  (13),
      .DEPTH  (8192),
      .OUT_REG(0)
  ) u_list (
      .i_clk   (clk),
      .i_run   (run),
      .o_errors(errors[10]),
      .o_checks(checks[10])
  );

  tb_ram_check #(
      .WIDTH  (13),
      .DEPTH  (8192),
      .OUT_REG(1)
  ) u_list_staged (
      .i_clk   (clk),
      .i_run   (run),
      .o_errors(errors[11]),
      .o_checks(checks[11])
  );

  tb_ram_check #(
      .WIDTH  (14),
      .DEPTH  (8192),
      .OUT_REG(0)
  ) u_cal_link (
      .i_clk   (clk),
      .i_run   (run),
      .o_errors(errors[12]),
      .o_checks(checks[12])
  );

  tb_ram_check #(
      .WIDTH  (13),
      .DEPTH  (2048),
      .OUT_REG(0)
  ) u_cal_head (
      .i_clk   (clk),
      .i_run   (run),
      .o_errors(errors[13]),
      .o_checks(checks[13])
  );

  tb_ram_check #(
      .WIDTH  (31),
      .DEPTH  (8192),
      .OUT_REG(0)
  ) u_head (
      .i_clk   (clk),
      .i_run   (run),
      .o_errors(errors[14]),
      .o_checks(checks[14])
  );

  tb_ram_check #(
      .WIDTH  (189),
      .DEPTH  (64),
      .OUT_REG(1)
  ) u_cc (
      .i_clk   (clk),
      .i_run   (run),
      .o_errors(errors[15]),
      .o_checks(checks[15])
  );

  tb_ram_check #(
      .WIDTH  (1024),
      .DEPTH  (8),
      .OUT_REG(0)
  ) u_lane_flops (
      .i_clk   (clk),
      .i_run   (run),
      .o_errors(errors[16]),
      .o_checks(checks[16])
  );

  tb_ram_check #(
      .WIDTH  (1024),
      .DEPTH  (16),
      .OUT_REG(0)
  ) u_hdr_flops (
      .i_clk   (clk),
      .i_run   (run),
      .o_errors(errors[17]),
      .o_checks(checks[17])
  );

  tb_ram_check #(
      .WIDTH  (984),
      .DEPTH  (16),
      .OUT_REG(1)
  ) u_seg_flops (
      .i_clk   (clk),
      .i_run   (run),
      .o_errors(errors[18]),
      .o_checks(checks[18])
  );

  tb_fifo_check #(
      .WIDTH(200),
      .DEPTH(32)
  ) u_fifo_ram (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_errors(errors[19]),
      .o_checks(checks[19])
  );

  tb_fifo_check #(
      .WIDTH(966),
      .DEPTH(16)
  ) u_fifo_wide (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_errors(errors[20]),
      .o_checks(checks[20])
  );

  // Mapping of each shape as tile depth, entries per word, rows and columns
  function automatic bit mapped(input int tile_depth, input int pack, input int rows,
                                input int columns, input int want_depth, input int want_pack,
                                input int want_rows, input int want_columns);
    return (tile_depth == want_depth) && (pack == want_pack) && (rows == want_rows) &&
        (columns == want_columns);
  endfunction

  `define BMJ_MAPPED(inst, depth, pack, rows, columns) \
    mapped(inst.dut.g_tiles.TILE_DEPTH, inst.dut.g_tiles.PACK, inst.dut.g_tiles.ROWS, \
           inst.dut.g_tiles.COLUMNS, depth, pack, rows, columns)

  initial begin
    if (!(
        `BMJ_MAPPED(u_deep, 64, 1, 5, 2)
        &&
        `BMJ_MAPPED(u_mid, 64, 1, 1, 2)
        &&
        `BMJ_MAPPED(u_shallow, 32, 1, 1, 3)
        &&
        `BMJ_MAPPED(u_exact, 128, 1, 2, 1)
        &&
        `BMJ_MAPPED(u_grouped, 128, 1, 17, 5)
        &&
        `BMJ_MAPPED(u_bit, 128, 64, 2, 1)
        &&
        `BMJ_MAPPED(u_link, 128, 4, 32, 1)
        &&
        `BMJ_MAPPED(u_link_staged, 128, 4, 32, 1)
        &&
        `BMJ_MAPPED(u_next, 128, 4, 64, 1)
        &&
        `BMJ_MAPPED(u_list, 128, 4, 16, 1)
        &&
        `BMJ_MAPPED(u_list_staged, 128, 4, 16, 1)
        &&
        `BMJ_MAPPED(u_cal_link, 128, 4, 16, 1)
        &&
        `BMJ_MAPPED(u_cal_head, 128, 4, 4, 1)
        &&
        `BMJ_MAPPED(u_head, 128, 2, 32, 1)
        &&
        `BMJ_MAPPED(u_cc, 64, 1, 1, 3)
        ) || (u_grouped.dut.g_tiles.ROW_BLOCKS != 5) || (
            u_grouped.dut.g_tiles.COLUMN_BLOCKS != 2) || (u_grouped.dut.g_tiles.DATA_GROUPS != 2) ||
            (u_link_staged.dut.g_tiles.DATA_GROUPS != 2) || ($bits(
            u_lane_flops.dut.g_flops.mem_r
        ) != 8 * 1024) || ($bits(
            u_hdr_flops.dut.g_flops.mem_r
        ) != 16 * 1024) || ($bits(
            u_seg_flops.dut.g_flops.mem_r
        ) != 16 * 984)) begin
      $display("TEST FAILED");
      $fatal(1, "bmj_ram_1r1w did not map to the expected tiles");
    end
  end

  `undef BMJ_MAPPED

  initial begin
    int total_errors;
    rst_n = 0;
    run   = 0;
    repeat (5) @(posedge clk);
    rst_n = 1;
    run   = 1;
    repeat (CYCLES) @(posedge clk);
    total_errors = 0;
    for (int index = 0; index < CHECKS; index++) begin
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

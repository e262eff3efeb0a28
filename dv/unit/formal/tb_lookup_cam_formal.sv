// Random drive of the bmj_lookup_cam formal harness
module tb_lookup_cam_formal;
  import bmj_pkg::*;

  localparam int DEPTH = 4;
  localparam int KEY_W = 3;
  localparam int INDEX_W = $clog2(DEPTH);
  localparam int CYCLES = 100000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [KEY_W-1:0] lk_key = '0;
  logic [KEY_W-1:0] eng_key = '0;
  logic wr_en = 1'b0;
  logic [INDEX_W-1:0] wr_index = '0;
  logic [KEY_W-1:0] wr_key = '0;
  conn_id_t wr_conn = '0;
  inc_t wr_inc = '0;
  logic clr_en = 1'b0;
  logic [INDEX_W-1:0] clr_index = '0;

  always #1 clk = !clk;

  bmj_lookup_cam_formal #(
      .DEPTH(DEPTH),
      .KEY_W(KEY_W)
  ) u_formal (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_lk_key   (lk_key),
      .i_eng_key  (eng_key),
      .i_wr_en    (wr_en),
      .i_wr_index (wr_index),
      .i_wr_key   (wr_key),
      .i_wr_conn  (wr_conn),
      .i_wr_inc   (wr_inc),
      .i_clr_en   (clr_en),
      .i_clr_index(clr_index)
  );

  // Stimulus
  // Writes go to a free entry with a key the table does not hold, and clears
  // to a held entry, as the lookup engine guarantees.
  initial begin
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      logic [KEY_W-1:0] key;
      logic [INDEX_W-1:0] index;
      logic dup;
      @(negedge clk);
      rst_n   <= 1'b1;
      lk_key  <= KEY_W'($urandom());
      eng_key <= KEY_W'($urandom());
      key   = KEY_W'($urandom());
      index = INDEX_W'($urandom());
      dup   = 1'b0;
      for (int i = 0; i < DEPTH; i++) begin
        dup |= u_formal.valid_r[i] && (u_formal.key_r[i] == key);
      end
      wr_en <= rst_n && ($urandom_range(99) < 40) && !u_formal.valid_r[index] && !dup;
      wr_index <= index;
      wr_key <= key;
      wr_conn <= conn_id_t'($urandom());
      wr_inc <= inc_t'($urandom());
      clr_en <= rst_n && ($urandom_range(
          99
      ) < 30) && u_formal.valid_r[index] && ($urandom_range(
          1
      ) == 0);
      clr_index <= index;
    end
    $display("%0d lookup hits, %0d engine hits, %0d full cycles", lk_hits, eng_hits, full_cycles);
    if (lk_hits < 1000 || eng_hits < 1000 || full_cycles < 100) begin
      $fatal(1, "weak stimulus");
    end
    $display("TEST PASSED");
    $finish;
  end

  // Reach of the checks
  int lk_hits = 0;
  int eng_hits = 0;
  int full_cycles = 0;

  always_ff @(posedge clk) begin
    lk_hits <= lk_hits + int'(u_formal.lk_hit);
    eng_hits <= eng_hits + int'(u_formal.eng_hit);
    full_cycles <= full_cycles + int'(u_formal.full);
  end

endmodule

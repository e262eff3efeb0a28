// Unit testbench of bmj_lookup
module tb_bmj_lookup;
  import bmj_pkg::*;
  import bmj_lookup_tb_pkg::*;

  parameter int N_CONN = 1024;
  parameter int N_LISTEN = 16;

  logic clk;

  bmj_lookup_tb_if vif (.clk(clk));

  bmj_lookup #(
      .N_CONN  (N_CONN),
      .N_LISTEN(N_LISTEN)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (vif.rst_n),
      .o_init_done  (vif.init_done),
      .i_seg_valid  (vif.seg_valid),
      .i_seg        (vif.seg),
      .o_event_valid(vif.event_valid),
      .o_event      (vif.event_out),
      .i_cmd_valid  (vif.cmd_valid),
      .o_cmd_ready  (vif.cmd_ready),
      .i_cmd        (vif.cmd),
      .o_resp_valid (vif.resp_valid),
      .o_resp       (vif.resp)
  );

  // Internal signals for coverage, the hash cross-check and stimulus timing
  for (genvar w = 0; w < CUCKOO_WAYS; w++) begin : g_index
    assign vif.s2_index[w] = 16'(dut.s2_index_r[w]);
  end
  assign vif.s2_valid = dut.s2_valid_r;
  assign vif.s5_valid = dut.s5_valid_r;
  assign vif.s5_live = dut.s5_live_r;
  assign vif.s5_stash_hit = dut.s5_stash_hit_r;
  assign vif.s5_cam_hit = dut.s5_cam_hit_r;
  assign vif.kick = dut.u_engine.kick;
  assign vif.cam_write = dut.cam_wr_en;
  assign vif.stash_valid = dut.u_engine.stash_valid_r;
  assign vif.stash_key = dut.u_engine.key_r;
  assign vif.sweep_index = int'(dut.sweep_index_r);
  assign vif.hash_count = int'(dut.o_hash_count);
  assign vif.cam_count = int'(dut.o_cam_count);

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    lookup_env #(
        .N_CONN  (N_CONN),
        .N_LISTEN(N_LISTEN)
    ) env;
    string test;
    if (!$value$plusargs("test=%s", test)) test = "random";
    env = new(vif);
    void'($value$plusargs("max_cycles=%d", env.max_cycles));
    env.run(test);
    $display("TEST PASSED");
    $finish;
  end

endmodule

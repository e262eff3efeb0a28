// Small-build variant of the bmj_tx_build testbench
module tb_tx_build_w64;
  tb_tx_build #(
      .DATA_W(64),
      .N_RING(4)
  ) u_tb ();
endmodule

// AXI4 manager rules and reset behaviour of the block, checked at its ports

module bmj_axi_checker #(
    parameter int DATA_W = 256
) (
    input logic clk,
    input logic rst_n,
    bmj_axi_if  axi,
    bmj_lite_if lite,
    bmj_stream_if rx,
    bmj_stream_if tx,
    bmj_misc_if misc
);
  import bmj_tb_pkg::*;
  localparam int BEAT = DATA_W / 8;
  localparam int SIZE = $clog2(BEAT);

  // Outputs are only checked from the second edge of reset, when the block's flops have seen it
  logic in_reset = 0;
  always_ff @(posedge clk) in_reset <= !rst_n;

  // request format
  a_aw_format :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi.awvalid |-> axi.awburst == 2'b01 && axi.awsize == SIZE && (axi.awlen + 1) * BEAT <= 256 &&
      axi.awaddr % BEAT == 0 && (axi.awaddr[11:0] + (axi.awlen + 1) * BEAT) <= 4096)
  else tb_fail($sformatf("AW burst addr=0x%0h len=%0d size=%0d burst=%0d breaks the burst rules", axi.awaddr,
                         axi.awlen, axi.awsize, axi.awburst));

  a_ar_format :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi.arvalid |-> axi.arburst == 2'b01 && axi.arsize == SIZE && (axi.arlen + 1) * BEAT <= 256 &&
      axi.araddr % BEAT == 0 && (axi.araddr[11:0] + (axi.arlen + 1) * BEAT) <= 4096)
  else tb_fail($sformatf("AR burst addr=0x%0h len=%0d size=%0d burst=%0d breaks the burst rules", axi.araddr,
                         axi.arlen, axi.arsize, axi.arburst));

  // valid held and payload stable until the handshake
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi.awvalid && !axi.awready |=> axi.awvalid && $stable(axi.awaddr) && $stable(axi.awid) && $stable(axi.awlen))
  else tb_fail("AW changed or dropped before AWREADY");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi.wvalid && !axi.wready |=> axi.wvalid && $stable(axi.wdata) && $stable(axi.wstrb) && $stable(axi.wlast))
  else tb_fail("W changed or dropped before WREADY");

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi.arvalid && !axi.arready |=> axi.arvalid && $stable(axi.araddr) && $stable(axi.arid) && $stable(axi.arlen))
  else tb_fail("AR changed or dropped before ARREADY");

  a_tx_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx.tvalid && !tx.tready |=> tx.tvalid && $stable(tx.tdata[DATA_W-1:0]) && $stable(tx.tkeep) && $stable(tx.tlast))
  else tb_fail("transmit beat changed or dropped before TREADY");

  a_lite_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) lite.bvalid && !lite.bready |=> lite.bvalid)
  else tb_fail("register BVALID dropped before BREADY");

  a_lite_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      lite.rvalid && !lite.rready |=> lite.rvalid && $stable(lite.rdata))
  else tb_fail("register read data changed before RREADY");

  a_irq_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      misc.irq_valid && !misc.irq_ready |=> misc.irq_valid && $stable(misc.irq_vector))
  else tb_fail("interrupt message changed or dropped before IRQ_READY");

  // every ready and valid output low while reset is held
  a_reset_quiet :
  assert property (@(posedge clk)
      !rst_n && in_reset |-> !axi.awvalid && !axi.wvalid && !axi.arvalid && !tx.tvalid && !rx.tready &&
      !lite.awready && !lite.wready && !lite.arready && !lite.bvalid && !lite.rvalid && !misc.irq_valid)
  else tb_fail("a ready or valid output is high during reset");
endmodule

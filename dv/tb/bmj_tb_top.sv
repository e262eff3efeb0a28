// Top-level testbench: the block, the interfaces and the class environment

module bmj_tb_top #(
    parameter int DATA_W = 256,
    parameter int N_CONN = 8192,
    parameter int N_QP = 64,
    parameter int N_RTAG = 64,
    parameter int N_WBURST = 128,
    parameter int N_LISTEN = 64,
    parameter int N_RING = 8
);
  import bmj_tb_pkg::*;
  localparam int KEEP_W = DATA_W / 8;

  logic clk = 0;
  always #1 clk = ~clk;

  bmj_stream_if rx (clk);
  bmj_stream_if tx (clk);
  bmj_axi_if axi (clk);
  bmj_lite_if lite (clk);
  bmj_misc_if misc (clk);

  logic [DATA_W-1:0] tx_tdata;
  logic [KEEP_W-1:0] tx_tkeep;
  logic [DATA_W-1:0] m_wdata;
  logic [KEEP_W-1:0] m_wstrb;

  assign tx.tdata = 256'(tx_tdata);
  assign tx.tkeep = 32'(tx_tkeep);
  assign axi.wdata = 256'(m_wdata);
  assign axi.wstrb = 32'(m_wstrb);

  bmj_top #(
      .DATA_W(DATA_W),
      .N_CONN(N_CONN),
      .N_QP(N_QP),
      .N_RTAG(N_RTAG),
      .N_WBURST(N_WBURST),
      .N_LISTEN(N_LISTEN),
      .N_RING(N_RING)
  ) dut (
      .i_clk(clk),
      .i_rst_n(misc.rst_n),
      .i_rx_tdata(rx.tdata[DATA_W-1:0]),
      .i_rx_tkeep(rx.tkeep[KEEP_W-1:0]),
      .i_rx_tlast(rx.tlast),
      .i_rx_tuser(rx.tuser),
      .i_rx_tvalid(rx.tvalid),
      .o_rx_tready(rx.tready),
      .o_tx_tdata(tx_tdata),
      .o_tx_tkeep(tx_tkeep),
      .o_tx_tlast(tx.tlast),
      .o_tx_tuser(tx.tuser),
      .o_tx_tvalid(tx.tvalid),
      .i_tx_tready(tx.tready),
      .o_m_awid(axi.awid),
      .o_m_awaddr(axi.awaddr),
      .o_m_awlen(axi.awlen),
      .o_m_awsize(axi.awsize),
      .o_m_awburst(axi.awburst),
      .o_m_awvalid(axi.awvalid),
      .i_m_awready(axi.awready),
      .o_m_wdata(m_wdata),
      .o_m_wstrb(m_wstrb),
      .o_m_wlast(axi.wlast),
      .o_m_wvalid(axi.wvalid),
      .i_m_wready(axi.wready),
      .i_m_bid(axi.bid),
      .i_m_bresp(axi.bresp),
      .i_m_bvalid(axi.bvalid),
      .o_m_bready(axi.bready),
      .o_m_arid(axi.arid),
      .o_m_araddr(axi.araddr),
      .o_m_arlen(axi.arlen),
      .o_m_arsize(axi.arsize),
      .o_m_arburst(axi.arburst),
      .o_m_arvalid(axi.arvalid),
      .i_m_arready(axi.arready),
      .i_m_rid(axi.rid),
      .i_m_rdata(axi.rdata[DATA_W-1:0]),
      .i_m_rresp(axi.rresp),
      .i_m_rlast(axi.rlast),
      .i_m_rvalid(axi.rvalid),
      .o_m_rready(axi.rready),
      .i_s_awaddr(lite.awaddr),
      .i_s_awvalid(lite.awvalid),
      .o_s_awready(lite.awready),
      .i_s_wdata(lite.wdata),
      .i_s_wstrb(lite.wstrb),
      .i_s_wvalid(lite.wvalid),
      .o_s_wready(lite.wready),
      .o_s_bresp(lite.bresp),
      .o_s_bvalid(lite.bvalid),
      .i_s_bready(lite.bready),
      .i_s_araddr(lite.araddr),
      .i_s_arvalid(lite.arvalid),
      .o_s_arready(lite.arready),
      .o_s_rdata(lite.rdata),
      .o_s_rresp(lite.rresp),
      .o_s_rvalid(lite.rvalid),
      .i_s_rready(lite.rready),
      .o_irq_vector(misc.irq_vector),
      .o_irq_valid(misc.irq_valid),
      .i_irq_ready(misc.irq_ready),
      .i_time_ns(misc.time_ns)
  );

  bmj_axi_checker #(
      .DATA_W(DATA_W)
  ) checker_inst (
      .clk(clk),
      .rst_n(misc.rst_n),
      .axi(axi),
      .lite(lite),
      .rx(rx),
      .tx(tx),
      .misc(misc)
  );

  bmj_env env;
  bmj_test test;

  // Inputs start low so the block sees a clean reset whatever the initial state
  initial begin
    misc.rst_n = 0;
    misc.irq_ready = 0;
    misc.time_ns = 0;
    rx.tvalid = 0;
    rx.tlast = 0;
    rx.tuser = 0;
    rx.tdata = '0;
    rx.tkeep = '0;
    tx.tready = 0;
    axi.awready = 0;
    axi.wready = 0;
    axi.bvalid = 0;
    axi.arready = 0;
    axi.rvalid = 0;
    axi.rlast = 0;
    axi.bid = 0;
    axi.bresp = 0;
    axi.rid = 0;
    axi.rdata = '0;
    axi.rresp = 0;
    lite.awvalid = 0;
    lite.wvalid = 0;
    lite.arvalid = 0;
    lite.bready = 0;
    lite.rready = 0;
    lite.awaddr = 0;
    lite.araddr = 0;
    lite.wdata = 0;
    lite.wstrb = 0;
    env = new(misc, rx, tx, axi, lite, DATA_W, N_CONN, N_QP, N_RING, N_RTAG, N_WBURST);
    test = bmj_test_factory::create(env);
    test.run();
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (env != null) env.tick();
  end
endmodule

// Reference model in the block's place, with the block's ports; built only by tb_ref.f

module bmj_top #(
    parameter int DATA_W = 256,
    parameter int N_CONN = 8192,
    parameter int N_QP = 64,
    parameter int N_RTAG = 64,
    parameter int N_WBURST = 128,
    parameter int N_LISTEN = 64,
    parameter int N_RING = 8,
    localparam int KEEP_W = DATA_W / 8
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic [DATA_W-1:0] i_rx_tdata,
    input  logic [KEEP_W-1:0] i_rx_tkeep,
    input  logic              i_rx_tlast,
    input  logic              i_rx_tuser,
    input  logic              i_rx_tvalid,
    output logic              o_rx_tready,
    output logic [DATA_W-1:0] o_tx_tdata,
    output logic [KEEP_W-1:0] o_tx_tkeep,
    output logic              o_tx_tlast,
    output logic              o_tx_tuser,
    output logic              o_tx_tvalid,
    input  logic              i_tx_tready,
    output logic [       5:0] o_m_awid,
    output logic [      63:0] o_m_awaddr,
    output logic [       7:0] o_m_awlen,
    output logic [       2:0] o_m_awsize,
    output logic [       1:0] o_m_awburst,
    output logic              o_m_awvalid,
    input  logic              i_m_awready,
    output logic [DATA_W-1:0] o_m_wdata,
    output logic [KEEP_W-1:0] o_m_wstrb,
    output logic              o_m_wlast,
    output logic              o_m_wvalid,
    input  logic              i_m_wready,
    input  logic [       5:0] i_m_bid,
    input  logic [       1:0] i_m_bresp,
    input  logic              i_m_bvalid,
    output logic              o_m_bready,
    output logic [       5:0] o_m_arid,
    output logic [      63:0] o_m_araddr,
    output logic [       7:0] o_m_arlen,
    output logic [       2:0] o_m_arsize,
    output logic [       1:0] o_m_arburst,
    output logic              o_m_arvalid,
    input  logic              i_m_arready,
    input  logic [       5:0] i_m_rid,
    input  logic [DATA_W-1:0] i_m_rdata,
    input  logic [       1:0] i_m_rresp,
    input  logic              i_m_rlast,
    input  logic              i_m_rvalid,
    output logic              o_m_rready,
    input  logic [      15:0] i_s_awaddr,
    input  logic              i_s_awvalid,
    output logic              o_s_awready,
    input  logic [      31:0] i_s_wdata,
    input  logic [       3:0] i_s_wstrb,
    input  logic              i_s_wvalid,
    output logic              o_s_wready,
    output logic [       1:0] o_s_bresp,
    output logic              o_s_bvalid,
    input  logic              i_s_bready,
    input  logic [      15:0] i_s_araddr,
    input  logic              i_s_arvalid,
    output logic              o_s_arready,
    output logic [      31:0] o_s_rdata,
    output logic [       1:0] o_s_rresp,
    output logic              o_s_rvalid,
    input  logic              i_s_rready,
    output logic [      10:0] o_irq_vector,
    output logic              o_irq_valid,
    input  logic              i_irq_ready,
    input  logic [      63:0] i_time_ns
);
  import bmj_tb_pkg::*;

  bmj_ref_model m = new(DATA_W, N_CONN, N_QP, N_RING);

  assign o_tx_tuser = 0;
  assign o_m_awsize = 3'($clog2(KEEP_W));
  assign o_m_arsize = 3'($clog2(KEEP_W));
  assign o_m_awburst = 2'b01;
  assign o_m_arburst = 2'b01;
  assign o_s_bresp = 0;
  assign o_s_rresp = 0;

  always @(posedge i_clk) begin
    m.rst_n = i_rst_n;
    m.rx_tdata = 256'(i_rx_tdata);
    m.rx_tkeep = 32'(i_rx_tkeep);
    m.rx_tlast = i_rx_tlast;
    m.rx_tuser = i_rx_tuser;
    m.rx_tvalid = i_rx_tvalid;
    m.tx_tready = i_tx_tready;
    m.awready = i_m_awready;
    m.wready = i_m_wready;
    m.bvalid = i_m_bvalid;
    m.bid = i_m_bid;
    m.bresp = i_m_bresp;
    m.arready = i_m_arready;
    m.rvalid = i_m_rvalid;
    m.rid = i_m_rid;
    m.rdata = 256'(i_m_rdata);
    m.rresp = i_m_rresp;
    m.rlast = i_m_rlast;
    m.s_awaddr = i_s_awaddr;
    m.s_awvalid = i_s_awvalid;
    m.s_wdata = i_s_wdata;
    m.s_wvalid = i_s_wvalid;
    m.s_bready = i_s_bready;
    m.s_araddr = i_s_araddr;
    m.s_arvalid = i_s_arvalid;
    m.s_rready = i_s_rready;
    m.irq_ready = i_irq_ready;
    m.now_ns = i_time_ns;
    m.tick();
    o_rx_tready <= m.o_rx_tready;
    o_tx_tdata <= m.tx_tdata[DATA_W-1:0];
    o_tx_tkeep <= m.tx_tkeep[KEEP_W-1:0];
    o_tx_tlast <= m.tx_tlast;
    o_tx_tvalid <= m.tx_tvalid;
    o_m_awid <= 6'(m.o_awid);
    o_m_awaddr <= m.o_awaddr;
    o_m_awlen <= 8'(m.o_awlen);
    o_m_awvalid <= m.o_awvalid;
    o_m_wdata <= m.o_wdata[DATA_W-1:0];
    o_m_wstrb <= m.o_wstrb[KEEP_W-1:0];
    o_m_wlast <= m.o_wlast;
    o_m_wvalid <= m.o_wvalid;
    o_m_bready <= m.o_bready;
    o_m_arid <= 6'(m.o_arid);
    o_m_araddr <= m.o_araddr;
    o_m_arlen <= 8'(m.o_arlen);
    o_m_arvalid <= m.o_arvalid;
    o_m_rready <= m.o_rready;
    o_s_awready <= m.s_awready;
    o_s_wready <= m.s_wready;
    o_s_bvalid <= m.s_bvalid;
    o_s_arready <= m.s_arready;
    o_s_rdata <= m.s_rdata;
    o_s_rvalid <= m.s_rvalid;
    o_irq_vector <= 11'(m.o_irq_vector);
    o_irq_valid <= m.o_irq_valid;
  end
endmodule

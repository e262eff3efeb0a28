// AXI4-Lite register front end with the global registers.
// We take one write and one read at a time. A write is performed once both its
// address and data have arrived, and a read waits while a write is half
// received, so a write and a read arriving together resolve write first.
// Queue-pair registers live in their owners, which see a one-cycle write strobe
// and answer a read one cycle after the request.
module bmj_host_regs
  import bmj_pkg::*;
  import bmj_host_pkg::*;
#(
    parameter int DATA_W = 256,
    parameter int N_QP   = 64,
    parameter int N_CONN = 8192
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_init_done,
    output cfg_t o_cfg,

    input logic [LITE_ADDR_W-1:0] i_s_awaddr,
    input logic i_s_awvalid,
    output logic o_s_awready,
    input logic [31:0] i_s_wdata,
    input logic [3:0] i_s_wstrb,
    input logic i_s_wvalid,
    output logic o_s_wready,
    output logic [1:0] o_s_bresp,
    output logic o_s_bvalid,
    input logic i_s_bready,
    input logic [LITE_ADDR_W-1:0] i_s_araddr,
    input logic i_s_arvalid,
    output logic o_s_arready,
    output logic [31:0] o_s_rdata,
    output logic [1:0] o_s_rresp,
    output logic o_s_rvalid,
    input logic i_s_rready,

    output logic o_qp_wr_valid,
    output qp_wr_t o_qp_wr,
    output logic o_qp_rd_valid,
    output qp_rd_t o_qp_rd,
    input logic [31:0] i_qp_rd_data,

    output logic [STAT_INDEX_W-1:0] o_stat_rd_idx,
    input logic [63:0] i_stat_rd_value,

    input status_t i_status
);

  localparam logic [31:0] ID_VALUE = 32'h424D_4A31;
  localparam logic [31:0] BUILD_VALUE = {16'(N_CONN / 64), 8'(N_QP), 8'(DATA_W / 8)};
  localparam logic [LITE_ADDR_W-1:3] STAT_FIRST = 13'h0010;
  localparam logic [3:0] QP_PAGE = 4'h1;

  // Global register offsets
  localparam logic [LITE_ADDR_W-1:0] A_ID = 16'h0000;
  localparam logic [LITE_ADDR_W-1:0] A_BUILD = 16'h0004;
  localparam logic [LITE_ADDR_W-1:0] A_CTRL = 16'h0008;
  localparam logic [LITE_ADDR_W-1:0] A_STATUS = 16'h000C;
  localparam logic [LITE_ADDR_W-1:0] A_MAC_LO = 16'h0010;
  localparam logic [LITE_ADDR_W-1:0] A_MAC_HI = 16'h0014;
  localparam logic [LITE_ADDR_W-1:0] A_IPV4 = 16'h0018;
  localparam logic [LITE_ADDR_W-1:0] A_IPV6_0 = 16'h0020;
  localparam logic [LITE_ADDR_W-1:0] A_IPV6_1 = 16'h0024;
  localparam logic [LITE_ADDR_W-1:0] A_IPV6_2 = 16'h0028;
  localparam logic [LITE_ADDR_W-1:0] A_IPV6_3 = 16'h002C;
  localparam logic [LITE_ADDR_W-1:0] A_RTO_MIN = 16'h0030;
  localparam logic [LITE_ADDR_W-1:0] A_RTO_MAX = 16'h0034;
  localparam logic [LITE_ADDR_W-1:0] A_DELACK = 16'h0038;
  localparam logic [LITE_ADDR_W-1:0] A_PACE_LEAD = 16'h003C;
  localparam logic [LITE_ADDR_W-1:0] A_TIME_WAIT = 16'h0040;
  localparam logic [LITE_ADDR_W-1:0] A_KEEPALIVE = 16'h0044;
  localparam logic [LITE_ADDR_W-1:0] A_KEEPALIVE_INTVL = 16'h0058;
  localparam logic [LITE_ADDR_W-1:0] A_RETRY = 16'h0048;
  localparam logic [LITE_ADDR_W-1:0] A_RAW_QP = 16'h004C;
  localparam logic [LITE_ADDR_W-1:0] A_SYN_RTO = 16'h0050;
  localparam logic [LITE_ADDR_W-1:0] A_ISN_KEY = 16'h0054;
  localparam logic [LITE_ADDR_W-1:0] A_FREE_CONN = 16'h0060;
  localparam logic [LITE_ADDR_W-1:0] A_LOOKUP_USED = 16'h0064;
  localparam logic [LITE_ADDR_W-1:0] A_TIMER_USED = 16'h0068;
  localparam logic [LITE_ADDR_W-1:0] A_SCHED_USED = 16'h006C;
  localparam logic [LITE_ADDR_W-1:0] A_BUSY = 16'h0070;

  typedef struct packed {
    logic enable;
    logic [31:0] mac_lo;
    logic [15:0] mac_hi;
    logic [31:0] ipv4;
    logic [3:0][31:0] ipv6;
    logic [23:0] rto_min;
    logic [23:0] rto_max;
    logic [23:0] delack;
    logic [15:0] pace_lead;
    logic [31:0] time_wait;
    logic [31:0] keepalive;
    logic [31:0] keepalive_intvl;
    logic [15:0] retry;
    qp_id_t raw_qp;
    logic [23:0] syn_rto;
    logic [31:0] isn_key;
  } glob_t;

  localparam glob_t GLOB_RESET = '{
      enable: 1'b0,
      mac_lo: '0,
      mac_hi: '0,
      ipv4: '0,
      ipv6: '0,
      rto_min: 24'd200_000,
      rto_max: 24'd16_000_000,
      delack: 24'd1_000,
      pace_lead: 16'd1_800,
      time_wait: 32'd60_000_000,
      keepalive: '0,
      keepalive_intvl: 32'd75_000_000,
      retry: 16'h396F,
      raw_qp: '0,
      syn_rto: 24'd1_000_000,
      isn_key: '0
  };

  glob_t glob_r;
  glob_t glob_nxt;
  logic init_done_r;
  status_t status_r;

  logic aw_have_r;
  logic [LITE_ADDR_W-1:0] aw_addr_r;
  logic w_have_r;
  logic [31:0] w_data_r;
  logic [3:0] w_strb_r;
  logic b_valid_r;
  logic write_now;
  logic [31:0] w_mask;

  logic rd_busy_r;
  logic ar_have_r;
  logic [LITE_ADDR_W-1:0] ar_addr_r;
  logic rd1_valid_r;
  logic [LITE_ADDR_W-1:0] rd1_addr_r;
  logic rd2_valid_r;
  logic rd2_qp_r;
  logic rd2_stat_lo_r;
  logic rd2_stat_hi_r;
  logic [31:0] rd2_glob_r;
  logic [31:0] stat_hi_r;
  logic r_valid_r;
  logic [31:0] r_data_r;
  logic launch_read;
  logic [31:0] glob_rd;
  logic rd1_stat;
  logic [LITE_ADDR_W-1:3] rd1_stat_off;

  function automatic logic is_qp_addr(input logic [LITE_ADDR_W-1:6] addr);
    return (addr[15:12] == QP_PAGE) && (int'(addr[11:6]) < N_QP);
  endfunction

  // Ready only while idle, and never in reset
  assign o_s_awready = i_rst_n && !aw_have_r && !b_valid_r;
  assign o_s_wready = i_rst_n && !w_have_r && !b_valid_r;
  assign o_s_arready = i_rst_n && !rd_busy_r;
  assign o_s_bvalid = b_valid_r;
  assign o_s_bresp = 2'b00;
  assign o_s_rvalid = r_valid_r;
  assign o_s_rdata = r_data_r;
  assign o_s_rresp = 2'b00;

  assign write_now = aw_have_r && w_have_r;
  assign w_mask = {{8{w_strb_r[3]}}, {8{w_strb_r[2]}}, {8{w_strb_r[1]}}, {8{w_strb_r[0]}}};

  // Write channel
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_have_r <= 1'b0;
      w_have_r  <= 1'b0;
      b_valid_r <= 1'b0;
    end else begin
      if (i_s_awvalid && o_s_awready) begin
        aw_have_r <= 1'b1;
      end
      if (i_s_wvalid && o_s_wready) begin
        w_have_r <= 1'b1;
      end
      if (write_now) begin
        aw_have_r <= 1'b0;
        w_have_r  <= 1'b0;
        b_valid_r <= 1'b1;
      end else if (b_valid_r && i_s_bready) begin
        b_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_s_awvalid && o_s_awready) begin
      aw_addr_r <= i_s_awaddr;
    end
    if (i_s_wvalid && o_s_wready) begin
      w_data_r <= i_s_wdata;
      w_strb_r <= i_s_wstrb;
    end
  end

  // Global register writes
  always_comb begin
    glob_nxt = glob_r;
    if (write_now) begin
      unique case ({
        aw_addr_r[LITE_ADDR_W-1:2], 2'b00
      })
        A_CTRL: glob_nxt.enable = w_strb_r[0] ? w_data_r[0] : glob_r.enable;
        A_MAC_LO: glob_nxt.mac_lo = (glob_r.mac_lo & ~w_mask) | (w_data_r & w_mask);
        A_MAC_HI:
        glob_nxt.mac_hi = (glob_r.mac_hi & ~w_mask[15:0]) | (w_data_r[15:0] & w_mask[15:0]);
        A_IPV4: glob_nxt.ipv4 = (glob_r.ipv4 & ~w_mask) | (w_data_r & w_mask);
        A_IPV6_0: glob_nxt.ipv6[3] = (glob_r.ipv6[3] & ~w_mask) | (w_data_r & w_mask);
        A_IPV6_1: glob_nxt.ipv6[2] = (glob_r.ipv6[2] & ~w_mask) | (w_data_r & w_mask);
        A_IPV6_2: glob_nxt.ipv6[1] = (glob_r.ipv6[1] & ~w_mask) | (w_data_r & w_mask);
        A_IPV6_3: glob_nxt.ipv6[0] = (glob_r.ipv6[0] & ~w_mask) | (w_data_r & w_mask);
        A_RTO_MIN:
        glob_nxt.rto_min = (glob_r.rto_min & ~w_mask[23:0]) | (w_data_r[23:0] & w_mask[23:0]);
        A_RTO_MAX:
        glob_nxt.rto_max = (glob_r.rto_max & ~w_mask[23:0]) | (w_data_r[23:0] & w_mask[23:0]);
        A_DELACK:
        glob_nxt.delack = (glob_r.delack & ~w_mask[23:0]) | (w_data_r[23:0] & w_mask[23:0]);
        A_PACE_LEAD:
        glob_nxt.pace_lead = (glob_r.pace_lead & ~w_mask[15:0]) | (w_data_r[15:0] & w_mask[15:0]);
        A_TIME_WAIT: glob_nxt.time_wait = (glob_r.time_wait & ~w_mask) | (w_data_r & w_mask);
        A_KEEPALIVE: glob_nxt.keepalive = (glob_r.keepalive & ~w_mask) | (w_data_r & w_mask);
        A_KEEPALIVE_INTVL:
        glob_nxt.keepalive_intvl = (glob_r.keepalive_intvl & ~w_mask) | (w_data_r & w_mask);
        A_RETRY: glob_nxt.retry = (glob_r.retry & ~w_mask[15:0]) | (w_data_r[15:0] & w_mask[15:0]);
        A_RAW_QP:
        glob_nxt.raw_qp = (glob_r.raw_qp & ~w_mask[QP_W-1:0]) | (w_data_r[QP_W-1:0] & w_mask[QP_W-1:0]);
        A_SYN_RTO:
        glob_nxt.syn_rto = (glob_r.syn_rto & ~w_mask[23:0]) | (w_data_r[23:0] & w_mask[23:0]);
        A_ISN_KEY: glob_nxt.isn_key = (glob_r.isn_key & ~w_mask) | (w_data_r & w_mask);
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      glob_r <= GLOB_RESET;
      init_done_r <= 1'b0;
    end else begin
      glob_r <= glob_nxt;
      init_done_r <= i_init_done;
    end
  end

  // Status counts, registered again here because they come from every unit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_r <= '0;
    end else begin
      status_r <= i_status;
    end
  end

  // Queue-pair register writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_qp_wr_valid <= 1'b0;
    end else begin
      o_qp_wr_valid <= write_now && is_qp_addr(aw_addr_r[LITE_ADDR_W-1:6]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_now) begin
      o_qp_wr.qp   <= QP_W'(aw_addr_r[11:6]);
      o_qp_wr.idx  <= qp_reg_e'(aw_addr_r[5:2]);
      o_qp_wr.data <= w_data_r;
      o_qp_wr.mask <= w_mask;
    end
  end

  // Read channel
  assign launch_read = ar_have_r && !aw_have_r && !w_have_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_busy_r   <= 1'b0;
      ar_have_r   <= 1'b0;
      rd1_valid_r <= 1'b0;
      rd2_valid_r <= 1'b0;
      r_valid_r   <= 1'b0;
    end else begin
      if (i_s_arvalid && o_s_arready) begin
        rd_busy_r <= 1'b1;
        ar_have_r <= 1'b1;
      end
      if (launch_read) begin
        ar_have_r <= 1'b0;
      end
      rd1_valid_r <= launch_read;
      rd2_valid_r <= rd1_valid_r;
      if (rd2_valid_r) begin
        r_valid_r <= 1'b1;
      end else if (r_valid_r && i_s_rready) begin
        r_valid_r <= 1'b0;
        rd_busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_s_arvalid && o_s_arready) begin
      ar_addr_r <= i_s_araddr;
    end
    if (launch_read) begin
      rd1_addr_r <= ar_addr_r;
    end
  end

  assign o_qp_rd_valid = rd1_valid_r && is_qp_addr(rd1_addr_r[LITE_ADDR_W-1:6]);
  assign o_qp_rd.qp = QP_W'(rd1_addr_r[11:6]);
  assign o_qp_rd.idx = qp_reg_e'(rd1_addr_r[5:2]);

  // Statistics from 0x0080, one 8-byte pair per counter
  assign rd1_stat_off = rd1_addr_r[LITE_ADDR_W-1:3] - STAT_FIRST;
  assign rd1_stat = (rd1_addr_r[LITE_ADDR_W-1:3] >= STAT_FIRST) &&
      (int'(rd1_stat_off) < N_STATS);
  assign o_stat_rd_idx = rd1_stat_off[STAT_INDEX_W+2:3];

  always_comb begin
    glob_rd = '0;
    unique case ({
      rd1_addr_r[LITE_ADDR_W-1:2], 2'b00
    })
      A_ID: glob_rd = ID_VALUE;
      A_BUILD: glob_rd = BUILD_VALUE;
      A_CTRL: glob_rd = {31'd0, glob_r.enable};
      A_STATUS: glob_rd = {31'd0, init_done_r};
      A_MAC_LO: glob_rd = glob_r.mac_lo;
      A_MAC_HI: glob_rd = {16'd0, glob_r.mac_hi};
      A_IPV4: glob_rd = glob_r.ipv4;
      A_IPV6_0: glob_rd = glob_r.ipv6[3];
      A_IPV6_1: glob_rd = glob_r.ipv6[2];
      A_IPV6_2: glob_rd = glob_r.ipv6[1];
      A_IPV6_3: glob_rd = glob_r.ipv6[0];
      A_RTO_MIN: glob_rd = {8'd0, glob_r.rto_min};
      A_RTO_MAX: glob_rd = {8'd0, glob_r.rto_max};
      A_DELACK: glob_rd = {8'd0, glob_r.delack};
      A_PACE_LEAD: glob_rd = {16'd0, glob_r.pace_lead};
      A_TIME_WAIT: glob_rd = glob_r.time_wait;
      A_KEEPALIVE: glob_rd = glob_r.keepalive;
      A_KEEPALIVE_INTVL: glob_rd = glob_r.keepalive_intvl;
      A_RETRY: glob_rd = {16'd0, glob_r.retry};
      A_RAW_QP: glob_rd = 32'(glob_r.raw_qp);
      A_SYN_RTO: glob_rd = {8'd0, glob_r.syn_rto};
      A_FREE_CONN: glob_rd = {16'd0, status_r.free_conn};
      A_LOOKUP_USED: glob_rd = {8'd0, status_r.lookup_cam, status_r.lookup_hash};
      A_TIMER_USED: glob_rd = {16'd0, status_r.timer_used};
      A_SCHED_USED: glob_rd = {16'd0, status_r.sched_used};
      A_BUSY: glob_rd = {8'd0, status_r.wr_bursts, status_r.rd_tags, status_r.rx_slots};
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    rd2_qp_r <= is_qp_addr(rd1_addr_r[LITE_ADDR_W-1:6]);
    rd2_stat_lo_r <= rd1_stat && !rd1_addr_r[2];
    rd2_stat_hi_r <= rd1_stat && rd1_addr_r[2];
    rd2_glob_r <= glob_rd;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_hi_r <= '0;
    end else if (rd2_valid_r && rd2_stat_lo_r) begin
      stat_hi_r <= i_stat_rd_value[63:32];
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd2_valid_r) begin
      if (rd2_qp_r) begin
        r_data_r <= i_qp_rd_data;
      end else if (rd2_stat_lo_r) begin
        r_data_r <= i_stat_rd_value[31:0];
      end else if (rd2_stat_hi_r) begin
        r_data_r <= stat_hi_r;
      end else begin
        r_data_r <= rd2_glob_r;
      end
    end
  end

  // Configuration out
  always_comb begin
    o_cfg = '0;
    o_cfg.enable = glob_r.enable;
    o_cfg.local_mac = {glob_r.mac_hi, glob_r.mac_lo};
    o_cfg.local_ipv4 = glob_r.ipv4;
    o_cfg.local_ipv6 = glob_r.ipv6;
    o_cfg.rto_min_us = glob_r.rto_min;
    o_cfg.rto_max_us = glob_r.rto_max;
    o_cfg.delack_us = glob_r.delack;
    o_cfg.pace_lead_ns = glob_r.pace_lead;
    o_cfg.time_wait_us = glob_r.time_wait;
    o_cfg.keepalive_us = glob_r.keepalive;
    o_cfg.keepalive_intvl_us = glob_r.keepalive_intvl;
    o_cfg.rtx_retries = glob_r.retry[3:0];
    o_cfg.syn_retries = glob_r.retry[7:4];
    o_cfg.keepalive_probes = glob_r.retry[11:8];
    o_cfg.dupack_threshold = glob_r.retry[15:12];
    o_cfg.raw_qp = glob_r.raw_qp;
    o_cfg.syn_rto_us = glob_r.syn_rto;
    o_cfg.isn_key = glob_r.isn_key;
  end

  // Checks
`ifndef SYNTHESIS
  a_b_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_s_bvalid && !i_s_bready) |=> o_s_bvalid);
  a_r_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_s_rvalid && !i_s_rready) |=> (o_s_rvalid && $stable(
      o_s_rdata
  )));
  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rd1_valid_r || rd2_valid_r || r_valid_r) |-> rd_busy_r);
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !(o_s_awready || o_s_wready || o_s_arready));
`endif

endmodule

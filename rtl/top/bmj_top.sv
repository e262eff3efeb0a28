// Bemidji-TOE top level
//
// Every unit is instantiated here and connected by name. The receive path runs
// rx_parse, lookup and the context pipeline, whose two computes emit placement,
// ACK, timer, scheduler and completion messages from W. The transmit path runs
// tx_sched grants through tx_build into the same pipeline and out to the MAC.
module bmj_top
  import bmj_pkg::*;
  import bmj_host_pkg::*;
  import bmj_ctx_pkg::*;
#(
    parameter int DATA_W = LARGE_DATA_W,
    parameter int N_CONN = LARGE_N_CONN,
    parameter int N_QP = LARGE_N_QP,
    parameter int N_RTAG = LARGE_N_RTAG,
    parameter int N_WBURST = LARGE_N_WBURST,
    parameter int N_LISTEN = LARGE_N_LISTEN,
    parameter int N_RING = LARGE_N_RING,
    localparam int KEEP_W = DATA_W / 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Network receive from the MAC
    input  logic [DATA_W-1:0] i_rx_tdata,
    input  logic [KEEP_W-1:0] i_rx_tkeep,
    input  logic              i_rx_tlast,
    input  logic              i_rx_tuser,
    input  logic              i_rx_tvalid,
    output logic              o_rx_tready,

    // Network transmit to the MAC
    output logic [DATA_W-1:0] o_tx_tdata,
    output logic [KEEP_W-1:0] o_tx_tkeep,
    output logic              o_tx_tlast,
    output logic              o_tx_tuser,
    output logic              o_tx_tvalid,
    input  logic              i_tx_tready,

    // Host memory, AXI4 manager
    output logic [AXI_ID_W-1:0] o_m_awid,
    output logic [        63:0] o_m_awaddr,
    output logic [         7:0] o_m_awlen,
    output logic [         2:0] o_m_awsize,
    output logic [         1:0] o_m_awburst,
    output logic                o_m_awvalid,
    input  logic                i_m_awready,
    output logic [  DATA_W-1:0] o_m_wdata,
    output logic [  KEEP_W-1:0] o_m_wstrb,
    output logic                o_m_wlast,
    output logic                o_m_wvalid,
    input  logic                i_m_wready,
    input  logic [AXI_ID_W-1:0] i_m_bid,
    input  logic [         1:0] i_m_bresp,
    input  logic                i_m_bvalid,
    output logic                o_m_bready,
    output logic [AXI_ID_W-1:0] o_m_arid,
    output logic [        63:0] o_m_araddr,
    output logic [         7:0] o_m_arlen,
    output logic [         2:0] o_m_arsize,
    output logic [         1:0] o_m_arburst,
    output logic                o_m_arvalid,
    input  logic                i_m_arready,
    input  logic [AXI_ID_W-1:0] i_m_rid,
    input  logic [  DATA_W-1:0] i_m_rdata,
    input  logic [         1:0] i_m_rresp,
    input  logic                i_m_rlast,
    input  logic                i_m_rvalid,
    output logic                o_m_rready,

    // Registers and doorbells, AXI4-Lite subordinate
    input  logic [LITE_ADDR_W-1:0] i_s_awaddr,
    input  logic                   i_s_awvalid,
    output logic                   o_s_awready,
    input  logic [           31:0] i_s_wdata,
    input  logic [            3:0] i_s_wstrb,
    input  logic                   i_s_wvalid,
    output logic                   o_s_wready,
    output logic [            1:0] o_s_bresp,
    output logic                   o_s_bvalid,
    input  logic                   i_s_bready,
    input  logic [LITE_ADDR_W-1:0] i_s_araddr,
    input  logic                   i_s_arvalid,
    output logic                   o_s_arready,
    output logic [           31:0] o_s_rdata,
    output logic [            1:0] o_s_rresp,
    output logic                   o_s_rvalid,
    input  logic                   i_s_rready,

    // Interrupt messages
    output logic [IRQ_VEC_W-1:0] o_irq_vector,
    output logic                 o_irq_valid,
    input  logic                 i_irq_ready,

    // Time base, nanoseconds
    input logic [63:0] i_time_ns
);

  localparam int FB_ADDR_W = SLOT_W + $clog2(RX_SLOT_BYTES / KEEP_W);
  localparam int N_RDQ = 3;
  localparam int N_WRQ = 4;
  localparam int RDQ_SQ = 0;
  localparam int RDQ_TX = 1;
  localparam int RDQ_RAW = 2;
  localparam int WRQ_RX = 0;
  localparam int WRQ_RAW = 1;
  localparam int WRQ_CQ = 2;
  localparam int WRQ_STATS = 3;

  // Free-running cycle count for last-beat stamps
  stamp_t cycle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= '0;
    end else begin
      cycle_r <= cycle_r + 1'b1;
    end
  end

  // Configuration and initialization
  cfg_t cfg;
  logic lookup_init_done;
  logic timer_init_done;
  logic conn_init_done;
  logic rx_place_init_done;
  logic tx_sched_init_done;
  logic tx_build_init_done;
  logic stats_init_done;
  logic init_done;
  logic [TICK_W-1:0] now_us;
  logic [US_HIGH_W-1:0] now_high;

  assign init_done = lookup_init_done && timer_init_done && conn_init_done &&
      rx_place_init_done && tx_sched_init_done && tx_build_init_done && stats_init_done;

  // Receive front end
  logic seg_valid;
  rx_seg_t seg;
  logic verdict_valid;
  logic [SLOT_W-1:0] verdict_slot;
  logic verdict_ok;
  logic exc_valid;
  exc_notice_t exc_notice;
  logic place_free_valid;
  logic [SLOT_W-1:0] place_free_slot;
  logic exc_free_valid;
  logic [SLOT_W-1:0] exc_free_slot;
  logic fb_rd_en;
  logic [FB_ADDR_W-1:0] fb_rd_addr;
  logic [DATA_W-1:0] fb_rd_data;
  logic [N_STATS-1:0] parse_stat_inc;

  // Lookup
  logic rx_event_valid;
  rx_event_t rx_event;
  logic lookup_cmd_valid;
  logic lookup_cmd_ready;
  lookup_cmd_t lookup_cmd;
  logic lookup_resp_valid;
  lookup_resp_t lookup_resp;

  // Pipeline ports
  logic tmr_ev_valid;
  logic tmr_ev_ready;
  tmr_event_t tmr_ev;
  logic tx_ev_valid;
  logic tx_ev_ready;
  tx_event_t tx_ev;
  logic conn_ev_valid;
  logic conn_ev_ready;
  host_event_t conn_ev;
  logic cc_ev_valid;
  logic cc_ev_ready;
  cc_event_t cc_ev;
  logic queues_ok;

  // Compute interface
  logic x_valid;
  pipe_ev_t x_ev;
  tmpl_t x_tmpl;
  rxs_t x_rxs;
  cong_t x_cong;
  txs_t x_txs;
  logic x_stale;
  logic w_squash;
  rx2tx_t rx2tx;
  logic w_tmpl_we;
  tmpl_t w_tmpl;
  logic w_rxs_we;
  rxs_t w_rxs;
  logic w_cong_we;
  cong_t w_cong;
  logic w_txs_we;
  txs_t w_txs;

  // Messages from W
  logic place_valid;
  place_cmd_t place_cmd;
  logic rxbuf_valid;
  rxbuf_post_t rxbuf;
  logic tmr_cmd_valid;
  tmr_cmd_t tmr_cmd;
  logic retire_valid;
  retire_t retire;
  logic rx_cpl_valid;
  cpl_req_t rx_cpl;
  logic host_rx_cpl_valid;
  cpl_req_t host_rx_cpl;
  logic ins_valid;
  lookup_cmd_t ins_cmd;
  logic rx_sched_valid;
  sched_msg_t rx_sched;
  logic release_valid;
  release_t release_req;
  logic rst_valid;
  rst_req_t rst_req;
  logic seg_cmd_valid;
  seg_cmd_t seg_cmd;
  logic ack_valid;
  ack_req_t ack_req;
  logic ackst_valid;
  ack_state_t ackst;
  logic tx_sched_valid;
  sched_msg_t tx_sched_msg;

  // Transmit side
  logic grant_valid;
  logic grant_ready;
  grant_t grant;
  logic build_sched_valid;
  sched_msg_t build_sched;
  logic seg_space_ok;
  logic send_valid;
  logic send_ready;
  send_req_t send_req;
  logic send_resp_valid;
  status_e send_resp_status;
  logic tx_cpl_valid;
  logic tx_cpl_ready;
  cpl_req_t tx_cpl;
  logic tx_cpl_busy;
  logic raw_tx_valid;
  logic raw_tx_ready;
  logic [DATA_W-1:0] raw_tx_data;
  logic [KEEP_W-1:0] raw_tx_keep;
  logic raw_tx_last;
  logic [N_STATS-1:0] build_stat_inc;

  // Host
  logic host_ev_valid;
  logic host_ev_ready;
  host_event_t host_ev;
  logic offer_valid;
  logic offer_ready;
  rxbuf_offer_t offer;
  logic offer_resp_valid;
  status_e offer_status;
  logic raw_post_valid;
  logic raw_post_ready;
  raw_req_t raw_post;
  logic raw_send_valid;
  logic raw_send_ready;
  raw_req_t raw_send;
  logic place_cpl_valid;
  logic place_cpl_ready;
  cpl_req_t place_cpl;
  logic [N_QP-1:0] host_qp_full;
  logic conn_cpl_valid;
  logic conn_cpl_ready;
  cpl_req_t conn_cpl;
  logic conn_report_valid;
  qp_id_t conn_report_qp;
  logic exc_cpl_valid;
  logic exc_cpl_ready;
  cpl_req_t exc_cpl;
  logic [STAT_INDEX_W-1:0] stat_rd_idx;
  logic [63:0] stat_rd_value;
  logic [N_STATS-1:0] exc_stat_inc;
  logic [N_STATS-1:0] stat_inc;
  logic [N_STATS-1:0] conn_stat_inc;
  logic listen_msg_valid;
  listen_msg_t listen_msg;
  logic [N_STATS-1:0] setup_stat_inc;
  logic tx_sent_valid;
  conn_id_t tx_sent_conn;
  logic [15:0] tx_sent_bytes;
  logic tx_sent_rtx;

  // Per-connection counters and CONN_STATS
  logic x_dupack;
  logic x_rto;
  logic x_rto_spurious;
  logic stats_room;
  logic stats_admit;
  logic conn_host_valid;
  logic stats_cpl_valid;
  logic stats_cpl_ready;
  cpl_req_t stats_cpl;

  // Close barrier
  logic barrier_valid;
  barrier_req_t barrier_req;
  barrier_t barrier_ack;
  logic barrier_owed;
  logic sends_owed;
  logic drained_valid;
  logic drained_ready;
  conn_id_t drained_conn;
  logic close_valid;
  close_report_t close_report;
  logic id_free_valid;
  logic [width_of(N_CONN)-1:0] id_free;

  // Occupancy counts for the status registers
  localparam int FREE_COUNT_W = $clog2(N_CONN + 1);
  localparam int HASH_COUNT_W = $clog2(CUCKOO_WAYS * (1 << width_of(N_CONN / 2)) + 1);
  localparam int CAM_COUNT_W = $clog2(CAM_DEPTH + 1);
  localparam int TIMER_USED_W = $clog2(6 * N_CONN + 5);
  localparam int SCHED_USED_W = $clog2(3 * N_CONN + 1);
  localparam int SLOT_COUNT_W = $clog2(N_RX_SLOT + 1);
  localparam int TAG_USED_W = $clog2(N_RTAG + 1);
  localparam int BURSTS_USED_W = $clog2(N_WBURST + 1);
  logic [FREE_COUNT_W-1:0] free_count;
  logic [HASH_COUNT_W-1:0] hash_count;
  logic [CAM_COUNT_W-1:0] cam_count;
  logic [TIMER_USED_W-1:0] timer_used;
  logic [SCHED_USED_W-1:0] sched_used;
  logic [SLOT_COUNT_W-1:0] slots_used;
  logic [TAG_USED_W-1:0] tags_used;
  logic [BURSTS_USED_W-1:0] bursts_used;
  status_t status;

  always_comb begin
    status.free_conn = 16'(free_count);
    status.lookup_hash = 16'(hash_count);
    status.lookup_cam = 8'(cam_count);
    status.timer_used = 16'(timer_used);
    status.sched_used = 16'(sched_used);
    status.rx_slots = 8'(slots_used);
    status.rd_tags = 8'(tags_used);
    status.wr_bursts = 8'(bursts_used);
  end

  // DMA clients
  logic [N_RDQ-1:0] dma_rd_valid;
  logic [N_RDQ-1:0] dma_rd_ready;
  dma_rd_req_t [N_RDQ-1:0] dma_rd_req;
  logic [N_RDQ-1:0] dma_rdd_valid;
  logic [DATA_W-1:0] dma_rdd_data;
  logic [KEEP_W-1:0] dma_rdd_keep;
  dma_rd_meta_t dma_rdd_meta;
  logic [N_WRQ-1:0] dma_wr_valid;
  logic [N_WRQ-1:0] dma_wr_ready;
  dma_wr_req_t [N_WRQ-1:0] dma_wr_req;
  logic [N_WRQ-1:0] dma_wrr_valid;
  dma_wr_resp_t dma_wrr;
  logic [N_WRQ-1:0] dma_src_valid;
  logic [7:0] dma_src_user;
  logic unused_src;

  // Only placement frees its frame slot at the source read
  assign unused_src = ^{dma_src_valid[WRQ_CQ], dma_src_valid[WRQ_RAW]};

  // Queue space for events other than receive events
  logic place_space_ok;
  logic timer_space_ok;
  logic sched_space_ok;
  logic host_space_ok;

  assign queues_ok = place_space_ok && timer_space_ok && sched_space_ok && host_space_ok;

  // Scheduler events
  logic sched_starve_event;
  logic [N_STATS-1:0] sched_stat_inc;

  always_comb begin
    sched_stat_inc = '0;
    sched_stat_inc[STAT_PACE_STARVE] = sched_starve_event;
  end

  assign stat_inc = parse_stat_inc | build_stat_inc | exc_stat_inc | conn_stat_inc |
      setup_stat_inc | sched_stat_inc;

  // CONN_STATS enters the pipeline only with a record place waiting for it
  assign conn_host_valid = host_ev_valid && ((host_ev.op != OP_CONN_STATS) || stats_room);
  assign stats_admit = conn_host_valid && host_ev_ready && (host_ev.op == OP_CONN_STATS);

  // Handshake outputs held low in reset, including the cycles before the first reset edge
  logic rx_tready_unit;
  logic tx_tvalid_unit;
  logic m_awvalid_unit;
  logic m_wvalid_unit;
  logic m_bready_unit;
  logic m_arvalid_unit;
  logic m_rready_unit;
  logic s_awready_unit;
  logic s_wready_unit;
  logic s_bvalid_unit;
  logic s_arready_unit;
  logic s_rvalid_unit;
  logic irq_valid_unit;

  assign o_rx_tready = rx_tready_unit && i_rst_n;
  assign o_tx_tvalid = tx_tvalid_unit && i_rst_n;
  assign o_m_awvalid = m_awvalid_unit && i_rst_n;
  assign o_m_wvalid = m_wvalid_unit && i_rst_n;
  assign o_m_bready = m_bready_unit && i_rst_n;
  assign o_m_arvalid = m_arvalid_unit && i_rst_n;
  assign o_m_rready = m_rready_unit && i_rst_n;
  assign o_s_awready = s_awready_unit && i_rst_n;
  assign o_s_wready = s_wready_unit && i_rst_n;
  assign o_s_bvalid = s_bvalid_unit && i_rst_n;
  assign o_s_arready = s_arready_unit && i_rst_n;
  assign o_s_rvalid = s_rvalid_unit && i_rst_n;
  assign o_irq_valid = irq_valid_unit && i_rst_n;

  bmj_rx_parse #(
      .DATA_W(DATA_W)
  ) u_rx_parse (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (cfg),
      .i_init_done      (init_done),
      .i_cycle          (cycle_r),
      .i_rx_tdata       (i_rx_tdata),
      .i_rx_tkeep       (i_rx_tkeep),
      .i_rx_tlast       (i_rx_tlast),
      .i_rx_tuser       (i_rx_tuser),
      .i_rx_tvalid      (i_rx_tvalid),
      .o_rx_tready      (rx_tready_unit),
      .o_seg_valid      (seg_valid),
      .o_seg            (seg),
      .o_verdict_valid  (verdict_valid),
      .o_verdict_slot   (verdict_slot),
      .o_verdict_ok     (verdict_ok),
      .o_exc_valid      (exc_valid),
      .o_exc            (exc_notice),
      .i_place_free_valid(place_free_valid),
      .i_place_free_slot(place_free_slot),
      .i_exc_free_valid (exc_free_valid),
      .i_exc_free_slot  (exc_free_slot),
      .i_fb_rd_en       (fb_rd_en),
      .i_fb_rd_addr     (fb_rd_addr),
      .o_fb_rd_data     (fb_rd_data),
      .o_stat_inc       (parse_stat_inc),
      .o_slots_used     (slots_used)
  );

  bmj_lookup #(
      .N_CONN  (N_CONN),
      .N_LISTEN(N_LISTEN)
  ) u_lookup (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_init_done  (lookup_init_done),
      .i_seg_valid  (seg_valid),
      .i_seg        (seg),
      .o_event_valid(rx_event_valid),
      .o_event      (rx_event),
      .i_cmd_valid  (lookup_cmd_valid),
      .o_cmd_ready  (lookup_cmd_ready),
      .i_cmd        (lookup_cmd),
      .o_resp_valid (lookup_resp_valid),
      .o_resp       (lookup_resp),
      .o_hash_count (hash_count),
      .o_cam_count  (cam_count)
  );

  bmj_ctx #(
      .N_CONN(N_CONN)
  ) u_ctx (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_rx_valid     (rx_event_valid),
      .i_rx_event     (rx_event),
      .i_verdict_valid(verdict_valid),
      .i_verdict_slot (verdict_slot),
      .i_verdict_ok   (verdict_ok),
      .i_tmr_valid    (tmr_ev_valid),
      .o_tmr_ready    (tmr_ev_ready),
      .i_tmr_event    (tmr_ev),
      .i_tx_valid     (tx_ev_valid),
      .o_tx_ready     (tx_ev_ready),
      .i_tx_event     (tx_ev),
      .i_host_valid   (conn_ev_valid),
      .o_host_ready   (conn_ev_ready),
      .i_host_event   (conn_ev),
      .i_cc_valid     (cc_ev_valid),
      .o_cc_ready     (cc_ev_ready),
      .i_cc_event     (cc_ev),
      .i_queues_ok    (queues_ok),
      .i_seg_space_ok (seg_space_ok),
      .o_x_valid      (x_valid),
      .o_x_ev         (x_ev),
      .o_x_tmpl       (x_tmpl),
      .o_x_rxs        (x_rxs),
      .o_x_cong       (x_cong),
      .o_x_txs        (x_txs),
      .o_x_stale      (x_stale),
      .o_w_squash     (w_squash),
      .i_w_tmpl_we    (w_tmpl_we),
      .i_w_tmpl       (w_tmpl),
      .i_w_rxs_we     (w_rxs_we),
      .i_w_rxs        (w_rxs),
      .i_w_cong_we    (w_cong_we),
      .i_w_cong       (w_cong),
      .i_w_txs_we     (w_txs_we),
      .i_w_txs        (w_txs)
  );

  bmj_rx_tcp u_rx_tcp (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (cfg),
      .i_now_us       (now_us),
      .i_now_high     (now_high),
      .i_x_valid      (x_valid),
      .i_x_ev         (x_ev),
      .i_x_tmpl       (x_tmpl),
      .i_x_rxs        (x_rxs),
      .i_x_cong       (x_cong),
      .i_x_txs        (x_txs),
      .i_x_stale      (x_stale),
      .i_w_squash     (w_squash),
      .o_rx2tx        (rx2tx),
      .o_w_tmpl_we    (w_tmpl_we),
      .o_w_tmpl       (w_tmpl),
      .o_w_rxs_we     (w_rxs_we),
      .o_w_rxs        (w_rxs),
      .o_w_cong_we    (w_cong_we),
      .o_w_cong       (w_cong),
      .o_place_valid  (place_valid),
      .o_place        (place_cmd),
      .o_rxbuf_valid  (rxbuf_valid),
      .o_rxbuf        (rxbuf),
      .o_tmr_valid    (tmr_cmd_valid),
      .o_tmr_cmd      (tmr_cmd),
      .o_retire_valid (retire_valid),
      .o_retire       (retire),
      .o_cpl_valid    (rx_cpl_valid),
      .o_cpl          (rx_cpl),
      .o_ins_valid    (ins_valid),
      .o_ins_cmd      (ins_cmd),
      .o_sched_valid  (rx_sched_valid),
      .o_sched        (rx_sched),
      .o_release_valid(release_valid),
      .o_release      (release_req),
      .o_rst_valid    (rst_valid),
      .o_rst          (rst_req),
      .o_ackst_valid  (ackst_valid),
      .o_ackst        (ackst),
      .o_listen_valid (listen_msg_valid),
      .o_listen_msg   (listen_msg),
      .o_x_dupack     (x_dupack),
      .o_x_rto        (x_rto),
      .o_x_rto_spurious(x_rto_spurious)
  );

  // Congestion side engines. They take their operands from the congestion
  // bank write at W, and every result re-enters the pipeline as an event of
  // its connection through a FIFO that only receive events outrank.
  localparam int CC_RESULT_DEPTH = 64;

  conn_id_t cc_x2_conn_r;
  inc_t cc_x2_inc_r;
  conn_id_t cc_w_conn_r;
  inc_t cc_w_inc_r;
  logic cc_side_valid;
  cc_event_t cc_side_ev;
  logic cc_results_ready;
  logic [$clog2(CC_RESULT_DEPTH+1)-1:0] cc_results_count;
  logic unused_cc_results_count;

  assign unused_cc_results_count = ^cc_results_count;

  always_ff @(posedge i_clk) begin
    cc_x2_conn_r <= x_ev.conn;
    cc_x2_inc_r  <= x_ev.inc;
    cc_w_conn_r  <= cc_x2_conn_r;
    cc_w_inc_r   <= cc_x2_inc_r;
  end

  bmj_cc_side u_cc_side (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (w_cong_we),
      .i_conn  (cc_w_conn_r),
      .i_inc   (cc_w_inc_r),
      .i_cong  (w_cong),
      .o_valid (cc_side_valid),
      .o_conn  (cc_side_ev.conn),
      .o_inc   (cc_side_ev.inc),
      .o_result(cc_side_ev.result)
  );

  bmj_fifo #(
      .WIDTH($bits(cc_event_t)),
      .DEPTH(CC_RESULT_DEPTH)
  ) u_cc_results (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(cc_side_valid),
      .o_ready(cc_results_ready),
      .i_data (cc_side_ev),
      .o_valid(cc_ev_valid),
      .i_ready(cc_ev_ready),
      .o_data (cc_ev),
      .o_count(cc_results_count)
  );

  logic [31:0] tsval_now;

  bmj_tx_compute u_tx_compute (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (cfg),
      .i_now_us     (now_us),
      .i_now_high   (now_high),
      .i_time_ns    (i_time_ns),
      .i_x_valid    (x_valid),
      .i_x_ev       (x_ev),
      .i_x_tmpl     (x_tmpl),
      .i_x_rxs      (x_rxs),
      .i_x_cong     (x_cong),
      .i_x_txs      (x_txs),
      .i_x_stale    (x_stale),
      .i_w_squash   (w_squash),
      .i_rx2tx      (rx2tx),
      .o_w_txs_we   (w_txs_we),
      .o_w_txs      (w_txs),
      .o_seg_valid  (seg_cmd_valid),
      .o_seg        (seg_cmd),
      .o_ack_valid  (ack_valid),
      .o_ack        (ack_req),
      .o_sched_valid(tx_sched_valid),
      .o_sched      (tx_sched_msg),
      .o_tsval      (tsval_now)
  );

  bmj_conn #(
      .N_CONN(N_CONN),
      .N_QP  (N_QP)
  ) u_conn (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_isn_key        (cfg.isn_key),
      .i_now_us         (now_us),
      .o_init_done      (conn_init_done),
      .i_host_valid     (conn_host_valid),
      .o_host_ready     (host_ev_ready),
      .i_host_event     (host_ev),
      .o_ev_valid       (conn_ev_valid),
      .i_ev_ready       (conn_ev_ready),
      .o_ev             (conn_ev),
      .i_ins_valid      (ins_valid),
      .i_ins_cmd        (ins_cmd),
      .i_listen_valid   (listen_msg_valid),
      .i_listen_msg     (listen_msg),
      .o_stat_inc       (setup_stat_inc),
      .i_release_valid  (release_valid),
      .i_release        (release_req),
      .i_rx_cpl_valid   (rx_cpl_valid),
      .i_rx_cpl         (rx_cpl),
      .o_rx_cpl_valid   (host_rx_cpl_valid),
      .o_rx_cpl         (host_rx_cpl),
      .i_tx_cpl_busy    (tx_cpl_busy),
      .i_qp_full        (host_qp_full),
      .o_lookup_valid   (lookup_cmd_valid),
      .i_lookup_ready   (lookup_cmd_ready),
      .o_lookup_cmd     (lookup_cmd),
      .i_lookup_resp_valid(lookup_resp_valid),
      .i_lookup_resp    (lookup_resp),
      .o_barrier_valid  (barrier_valid),
      .o_barrier        (barrier_req),
      .i_barrier_ack    (barrier_ack),
      .i_barrier_owed   (barrier_owed),
      .i_sends_owed     (sends_owed),
      .o_close_valid    (close_valid),
      .o_close          (close_report),
      .i_id_free_valid  (id_free_valid),
      .i_id_free        (id_free),
      .o_cpl_valid      (conn_cpl_valid),
      .i_cpl_ready      (conn_cpl_ready),
      .o_cpl            (conn_cpl),
      .o_report_valid   (conn_report_valid),
      .o_report_qp      (conn_report_qp),
      .o_free_count     (free_count)
  );

  bmj_timer #(
      .N_CONN(N_CONN)
  ) u_timer (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_init_done    (timer_init_done),
      .i_time_ns      (i_time_ns),
      .o_now_us       (now_us),
      .o_now_high     (now_high),
      .i_cmd_valid    (tmr_cmd_valid),
      .i_cmd          (tmr_cmd),
      .o_space_ok     (timer_space_ok),
      .o_exp_valid    (tmr_ev_valid),
      .i_exp_ready    (tmr_ev_ready),
      .o_exp          (tmr_ev),
      .i_barrier_valid(barrier_valid),
      .i_barrier      (barrier_req),
      .o_barrier_ack  (barrier_ack.timer),
      .o_used         (timer_used)
  );

  // Bookings between the scheduler and the transmit mux: the two earliest not
  // yet started, starts, lane frames, and raw frames and frames booked again
  logic next_resv_valid;
  logic [39:0] next_resv_ns;
  logic after_resv_valid;
  logic [39:0] after_resv_ns;
  logic prot_resv_valid;
  logic [39:0] prot_resv_ns;
  logic ctrl_raw_resv_valid;
  logic [39:0] ctrl_raw_resv_ns;
  logic resv_started_valid;
  logic [39:0] resv_started_ns;
  logic resv_kind_valid;
  logic resv_kind_ctrl;
  logic [39:0] resv_kind_ns;
  logic lane_wire_valid;
  logic [15:0] lane_wire_len;
  logic raw_book_valid;
  logic [15:0] raw_book_len;
  logic raw_book_ready;
  logic [39:0] raw_book_depart_ns;
  logic [15:0] raw_tx_len;

  bmj_tx_sched #(
      .DATA_W(DATA_W),
      .N_CONN(N_CONN)
  ) u_tx_sched (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_init_done    (tx_sched_init_done),
      .i_cfg          (cfg),
      .i_time_ns      (i_time_ns),
      .i_rx_msg_valid (rx_sched_valid),
      .i_rx_msg       (rx_sched),
      .i_tx_msg_valid (tx_sched_valid),
      .i_tx_msg       (tx_sched_msg),
      .i_build_msg_valid(build_sched_valid),
      .i_build_msg    (build_sched),
      .o_space_ok     (sched_space_ok),
      .o_grant_valid  (grant_valid),
      .i_grant_ready  (grant_ready),
      .o_grant        (grant),
      .o_next_resv_valid(next_resv_valid),
      .o_next_resv_ns (next_resv_ns),
      .o_after_resv_valid(after_resv_valid),
      .o_after_resv_ns(after_resv_ns),
      .o_prot_resv_valid(prot_resv_valid),
      .o_prot_resv_ns (prot_resv_ns),
      .o_ctrl_raw_resv_valid(ctrl_raw_resv_valid),
      .o_ctrl_raw_resv_ns(ctrl_raw_resv_ns),
      .i_started_valid(resv_started_valid),
      .i_started_ns   (resv_started_ns),
      .i_kind_valid   (resv_kind_valid),
      .i_kind_ctrl    (resv_kind_ctrl),
      .i_kind_ns      (resv_kind_ns),
      .i_lane_wire_valid(lane_wire_valid),
      .i_lane_wire_len(lane_wire_len),
      .i_raw_book_valid(raw_book_valid),
      .i_raw_book_len (raw_book_len),
      .o_raw_book_ready(raw_book_ready),
      .o_raw_book_depart_ns(raw_book_depart_ns),
      .i_barrier_valid(barrier_valid),
      .i_barrier      (barrier_req),
      .o_barrier_ack  (barrier_ack.tx_sched),
      .o_used         (sched_used),
      .o_starve_event (sched_starve_event)
  );

  bmj_tx_build #(
      .DATA_W(DATA_W),
      .N_CONN(N_CONN),
      .N_RING(N_RING),
      .N_QP  (N_QP)
  ) u_tx_build (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .o_init_done      (tx_build_init_done),
      .i_cfg            (cfg),
      .i_cycle          (cycle_r),
      .i_time_ns        (i_time_ns),
      .i_next_resv_valid(next_resv_valid),
      .i_next_resv_ns   (next_resv_ns),
      .i_after_resv_valid(after_resv_valid),
      .i_after_resv_ns  (after_resv_ns),
      .i_prot_resv_valid(prot_resv_valid),
      .i_prot_resv_ns   (prot_resv_ns),
      .i_ctrl_raw_resv_valid(ctrl_raw_resv_valid),
      .i_ctrl_raw_resv_ns(ctrl_raw_resv_ns),
      .o_started_valid  (resv_started_valid),
      .o_started_ns     (resv_started_ns),
      .o_kind_valid     (resv_kind_valid),
      .o_kind_ctrl      (resv_kind_ctrl),
      .o_kind_ns        (resv_kind_ns),
      .o_lane_wire_valid(lane_wire_valid),
      .o_lane_wire_len  (lane_wire_len),
      .o_raw_book_valid (raw_book_valid),
      .o_raw_book_len   (raw_book_len),
      .i_raw_book_ready (raw_book_ready),
      .i_raw_book_depart_ns(raw_book_depart_ns),
      .i_tsval          (tsval_now),
      .i_send_valid     (send_valid),
      .o_send_ready     (send_ready),
      .i_send           (send_req),
      .o_send_resp_valid(send_resp_valid),
      .o_send_resp_status(send_resp_status),
      .i_grant_valid    (grant_valid),
      .o_grant_ready    (grant_ready),
      .i_grant          (grant),
      .o_txev_valid     (tx_ev_valid),
      .i_txev_ready     (tx_ev_ready),
      .o_txev           (tx_ev),
      .o_sched_valid    (build_sched_valid),
      .o_sched          (build_sched),
      .i_snoop_valid    (tx_sched_valid),
      .i_snoop          (tx_sched_msg),
      .i_seg_valid      (seg_cmd_valid),
      .i_seg            (seg_cmd),
      .o_seg_space_ok   (seg_space_ok),
      .i_ack_valid      (ack_valid),
      .i_ack            (ack_req),
      .i_ackst_valid    (ackst_valid),
      .i_ackst          (ackst),
      .i_rst_valid      (rst_valid),
      .i_rst            (rst_req),
      .i_retire_valid   (retire_valid),
      .i_retire         (retire),
      .o_cpl_valid      (tx_cpl_valid),
      .i_cpl_ready      (tx_cpl_ready),
      .o_cpl            (tx_cpl),
      .o_cpl_busy       (tx_cpl_busy),
      .i_qp_full        (host_qp_full),
      .o_rd_valid       (dma_rd_valid[RDQ_TX]),
      .i_rd_ready       (dma_rd_ready[RDQ_TX]),
      .o_rd_req         (dma_rd_req[RDQ_TX]),
      .i_rdd_valid      (dma_rdd_valid[RDQ_TX]),
      .i_rdd_data       (dma_rdd_data),
      .i_rdd_keep       (dma_rdd_keep),
      .i_rdd_meta       (dma_rdd_meta),
      .i_raw_valid      (raw_tx_valid),
      .o_raw_ready      (raw_tx_ready),
      .i_raw_data       (raw_tx_data),
      .i_raw_keep       (raw_tx_keep),
      .i_raw_last       (raw_tx_last),
      .i_raw_len        (raw_tx_len),
      .o_tx_tdata       (o_tx_tdata),
      .o_tx_tkeep       (o_tx_tkeep),
      .o_tx_tlast       (o_tx_tlast),
      .o_tx_tuser       (o_tx_tuser),
      .o_tx_tvalid      (tx_tvalid_unit),
      .i_tx_tready      (i_tx_tready),
      .i_barrier_valid  (barrier_valid),
      .i_barrier        (barrier_req),
      .o_barrier_ack    (barrier_ack.tx_build),
      .o_barrier_owed   (sends_owed),
      .o_drained_valid  (drained_valid),
      .i_drained_ready  (drained_ready),
      .o_drained_conn   (drained_conn),
      .o_stat_inc       (build_stat_inc),
      .o_sent_valid     (tx_sent_valid),
      .o_sent_conn      (tx_sent_conn),
      .o_sent_bytes     (tx_sent_bytes),
      .o_sent_rtx       (tx_sent_rtx)
  );

  bmj_rx_place #(
      .N_CONN(N_CONN),
      .N_RING(N_RING),
      .N_QP  (N_QP)
  ) u_rx_place (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_init_done    (rx_place_init_done),
      .i_place_valid  (place_valid),
      .i_place        (place_cmd),
      .i_rxbuf_valid  (rxbuf_valid),
      .i_rxbuf        (rxbuf),
      .o_space_ok     (place_space_ok),
      .i_offer_valid  (offer_valid),
      .o_offer_ready  (offer_ready),
      .i_offer        (offer),
      .o_offer_resp_valid(offer_resp_valid),
      .o_offer_status (offer_status),
      .o_wr_valid     (dma_wr_valid[WRQ_RX]),
      .i_wr_ready     (dma_wr_ready[WRQ_RX]),
      .o_wr_req       (dma_wr_req[WRQ_RX]),
      .i_wrr_valid    (dma_wrr_valid[WRQ_RX]),
      .i_wrr          (dma_wrr),
      .i_src_valid    (dma_src_valid[WRQ_RX]),
      .i_src_user     (dma_src_user),
      .o_free_valid   (place_free_valid),
      .o_free_slot    (place_free_slot),
      .o_cpl_valid    (place_cpl_valid),
      .i_cpl_ready    (place_cpl_ready),
      .o_cpl          (place_cpl),
      .i_qp_full      (host_qp_full),
      .i_barrier_valid(barrier_valid),
      .i_barrier      (barrier_req),
      .o_barrier_ack  (barrier_ack.rx_place),
      .o_barrier_owed (barrier_owed),
      .i_close_valid  (close_valid),
      .i_close        (close_report),
      .i_drained_valid(drained_valid),
      .o_drained_ready(drained_ready),
      .i_drained_conn (drained_conn),
      .o_id_free_valid(id_free_valid),
      .o_id_free      (id_free)
  );

  bmj_dma #(
      .DATA_W  (DATA_W),
      .N_RTAG  (N_RTAG),
      .N_WBURST(N_WBURST),
      .N_RDQ   (N_RDQ),
      .N_WRQ   (N_WRQ),
      .FB_ADDR_W(FB_ADDR_W)
  ) u_dma (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rd_valid   (dma_rd_valid),
      .o_rd_ready   (dma_rd_ready),
      .i_rd_req     (dma_rd_req),
      .o_rdd_valid  (dma_rdd_valid),
      .o_rdd_data   (dma_rdd_data),
      .o_rdd_keep   (dma_rdd_keep),
      .o_rdd_meta   (dma_rdd_meta),
      .i_wr_valid   (dma_wr_valid),
      .o_wr_ready   (dma_wr_ready),
      .i_wr_req     (dma_wr_req),
      .o_wrr_valid  (dma_wrr_valid),
      .o_wrr        (dma_wrr),
      .o_src_valid  (dma_src_valid),
      .o_src_user   (dma_src_user),
      .o_fb_rd_en   (fb_rd_en),
      .o_fb_rd_addr (fb_rd_addr),
      .i_fb_rd_data (fb_rd_data),
      .o_m_awid     (o_m_awid),
      .o_m_awaddr   (o_m_awaddr),
      .o_m_awlen    (o_m_awlen),
      .o_m_awsize   (o_m_awsize),
      .o_m_awburst  (o_m_awburst),
      .o_m_awvalid  (m_awvalid_unit),
      .i_m_awready  (i_m_awready),
      .o_m_wdata    (o_m_wdata),
      .o_m_wstrb    (o_m_wstrb),
      .o_m_wlast    (o_m_wlast),
      .o_m_wvalid   (m_wvalid_unit),
      .i_m_wready   (i_m_wready),
      .i_m_bid      (i_m_bid),
      .i_m_bresp    (i_m_bresp),
      .i_m_bvalid   (i_m_bvalid),
      .o_m_bready   (m_bready_unit),
      .o_m_arid     (o_m_arid),
      .o_m_araddr   (o_m_araddr),
      .o_m_arlen    (o_m_arlen),
      .o_m_arsize   (o_m_arsize),
      .o_m_arburst  (o_m_arburst),
      .o_m_arvalid  (m_arvalid_unit),
      .i_m_arready  (i_m_arready),
      .i_m_rid      (i_m_rid),
      .i_m_rdata    (i_m_rdata),
      .i_m_rresp    (i_m_rresp),
      .i_m_rlast    (i_m_rlast),
      .i_m_rvalid   (i_m_rvalid),
      .o_m_rready   (m_rready_unit),
      .o_tags_used  (tags_used),
      .o_bursts_used(bursts_used)
  );

  bmj_host #(
      .DATA_W(DATA_W),
      .N_QP  (N_QP),
      .N_CONN(N_CONN)
  ) u_host (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_init_done     (init_done),
      .i_time_ns       (i_time_ns),
      .o_cfg           (cfg),
      .i_s_awaddr      (i_s_awaddr),
      .i_s_awvalid     (i_s_awvalid),
      .o_s_awready     (s_awready_unit),
      .i_s_wdata       (i_s_wdata),
      .i_s_wstrb       (i_s_wstrb),
      .i_s_wvalid      (i_s_wvalid),
      .o_s_wready      (s_wready_unit),
      .o_s_bresp       (o_s_bresp),
      .o_s_bvalid      (s_bvalid_unit),
      .i_s_bready      (i_s_bready),
      .i_s_araddr      (i_s_araddr),
      .i_s_arvalid     (i_s_arvalid),
      .o_s_arready     (s_arready_unit),
      .o_s_rdata       (o_s_rdata),
      .o_s_rresp       (o_s_rresp),
      .o_s_rvalid      (s_rvalid_unit),
      .i_s_rready      (i_s_rready),
      .o_irq_vector    (o_irq_vector),
      .o_irq_valid     (irq_valid_unit),
      .i_irq_ready     (i_irq_ready),
      .o_rd_valid      (dma_rd_valid[RDQ_SQ]),
      .i_rd_ready      (dma_rd_ready[RDQ_SQ]),
      .o_rd_req        (dma_rd_req[RDQ_SQ]),
      .i_rdd_valid     (dma_rdd_valid[RDQ_SQ]),
      .i_rdd_data      (dma_rdd_data),
      .i_rdd_keep      (dma_rdd_keep),
      .i_rdd_meta      (dma_rdd_meta),
      .o_wr_valid      (dma_wr_valid[WRQ_CQ]),
      .i_wr_ready      (dma_wr_ready[WRQ_CQ]),
      .o_wr_req        (dma_wr_req[WRQ_CQ]),
      .i_wrr_valid     (dma_wrr_valid[WRQ_CQ]),
      .i_wrr           (dma_wrr),
      .o_ev_valid      (host_ev_valid),
      .i_ev_ready      (host_ev_ready),
      .o_ev            (host_ev),
      .o_space_ok      (host_space_ok),
      .o_qp_full       (host_qp_full),
      .o_send_valid    (send_valid),
      .i_send_ready    (send_ready),
      .o_send          (send_req),
      .i_send_resp_valid(send_resp_valid),
      .i_send_resp_status(send_resp_status),
      .o_offer_valid   (offer_valid),
      .i_offer_ready   (offer_ready),
      .o_offer         (offer),
      .i_offer_resp_valid(offer_resp_valid),
      .i_offer_status  (offer_status),
      .o_raw_post_valid(raw_post_valid),
      .i_raw_post_ready(raw_post_ready),
      .o_raw_post      (raw_post),
      .o_raw_send_valid(raw_send_valid),
      .i_raw_send_ready(raw_send_ready),
      .o_raw_send      (raw_send),
      .i_rx_cpl_valid  (host_rx_cpl_valid),
      .i_rx_cpl        (host_rx_cpl),
      .i_place_cpl_valid(place_cpl_valid),
      .o_place_cpl_ready(place_cpl_ready),
      .i_place_cpl     (place_cpl),
      .i_tx_cpl_valid  (tx_cpl_valid),
      .o_tx_cpl_ready  (tx_cpl_ready),
      .i_tx_cpl        (tx_cpl),
      .i_conn_cpl_valid(conn_cpl_valid),
      .o_conn_cpl_ready(conn_cpl_ready),
      .i_conn_cpl      (conn_cpl),
      .i_conn_report_valid(conn_report_valid),
      .i_conn_report_qp(conn_report_qp),
      .i_exc_cpl_valid (exc_cpl_valid),
      .o_exc_cpl_ready (exc_cpl_ready),
      .i_exc_cpl       (exc_cpl),
      .i_stats_cpl_valid(stats_cpl_valid),
      .o_stats_cpl_ready(stats_cpl_ready),
      .i_stats_cpl     (stats_cpl),
      .o_stat_rd_idx   (stat_rd_idx),
      .i_stat_rd_value (stat_rd_value),
      .i_status        (status)
  );

  bmj_exc #(
      .DATA_W(DATA_W)
  ) u_exc (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (cfg),
      .i_exc_valid     (exc_valid),
      .i_exc           (exc_notice),
      .o_free_valid    (exc_free_valid),
      .o_free_slot     (exc_free_slot),
      .i_raw_post_valid(raw_post_valid),
      .o_raw_post_ready(raw_post_ready),
      .i_raw_post      (raw_post),
      .i_raw_send_valid(raw_send_valid),
      .o_raw_send_ready(raw_send_ready),
      .i_raw_send      (raw_send),
      .o_wr_valid      (dma_wr_valid[WRQ_RAW]),
      .i_wr_ready      (dma_wr_ready[WRQ_RAW]),
      .o_wr_req        (dma_wr_req[WRQ_RAW]),
      .i_wrr_valid     (dma_wrr_valid[WRQ_RAW]),
      .i_wrr           (dma_wrr),
      .o_rd_valid      (dma_rd_valid[RDQ_RAW]),
      .i_rd_ready      (dma_rd_ready[RDQ_RAW]),
      .o_rd_req        (dma_rd_req[RDQ_RAW]),
      .i_rdd_valid     (dma_rdd_valid[RDQ_RAW]),
      .i_rdd_data      (dma_rdd_data),
      .i_rdd_keep      (dma_rdd_keep),
      .i_rdd_meta      (dma_rdd_meta),
      .o_raw_valid     (raw_tx_valid),
      .i_raw_ready     (raw_tx_ready),
      .o_raw_data      (raw_tx_data),
      .o_raw_keep      (raw_tx_keep),
      .o_raw_last      (raw_tx_last),
      .o_raw_len       (raw_tx_len),
      .i_tx_last_taken (o_tx_tvalid && i_tx_tready && o_tx_tlast),
      .o_cpl_valid     (exc_cpl_valid),
      .i_cpl_ready     (exc_cpl_ready),
      .o_cpl           (exc_cpl),
      .o_stat_inc      (exc_stat_inc)
  );

  bmj_stats_conn #(
      .N_CONN(N_CONN)
  ) u_stats_conn (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_init_done(stats_init_done),
      .i_x_valid  (x_valid),
      .i_x_ev     (x_ev),
      .i_x_tmpl   (x_tmpl),
      .i_x_rxs    (x_rxs),
      .i_x_cong   (x_cong),
      .i_x_stale  (x_stale),
      .i_x_dupack (x_dupack),
      .i_x_rto    (x_rto),
      .i_x_rto_spurious(x_rto_spurious),
      .i_w_squash (w_squash),
      .i_ins_valid(ins_valid),
      .i_ins      (ins_cmd),
      .i_sent_valid(tx_sent_valid),
      .i_sent_conn(tx_sent_conn),
      .i_sent_bytes(tx_sent_bytes),
      .i_sent_rtx (tx_sent_rtx),
      .i_admit    (stats_admit),
      .o_room     (stats_room),
      .o_wr_valid (dma_wr_valid[WRQ_STATS]),
      .i_wr_ready (dma_wr_ready[WRQ_STATS]),
      .o_wr_req   (dma_wr_req[WRQ_STATS]),
      .i_wrr_valid(dma_wrr_valid[WRQ_STATS]),
      .i_wrr      (dma_wrr),
      .o_cpl_valid(stats_cpl_valid),
      .i_cpl_ready(stats_cpl_ready),
      .o_cpl      (stats_cpl),
      .o_stat_inc (conn_stat_inc)
  );

  bmj_stats #(
      .DATA_W(DATA_W)
  ) u_stats (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_inc          (stat_inc),
      .i_rx_beat      (i_rx_tvalid && o_rx_tready),
      .i_rx_keep      (i_rx_tkeep),
      .i_tx_beat      (o_tx_tvalid && i_tx_tready),
      .i_tx_keep      (o_tx_tkeep),
      .i_alloc_valid  (ins_valid),
      .i_release_valid(release_valid),
      .i_state_valid  (rx_cpl_valid),
      .i_state        (rx_cpl),
      .i_rd_idx       (stat_rd_idx),
      .o_rd_value     (stat_rd_value)
  );

`ifndef SYNTHESIS
  // Results wait only behind receive events, whose bursts are bounded by the
  // receive frame slots, so the result FIFO never fills
  a_cc_result_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cc_side_valid |-> cc_results_ready);
`endif

endmodule

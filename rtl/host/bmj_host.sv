// Host interface: registers, queue pairs, submission fetch and dispatch,
// completion writer and interrupts.
// The register front end broadcasts queue-pair register writes to the three
// owners of per-queue-pair state (fetch, completion writer, interrupts), and
// ORs their read answers. Fetched chunks go to the dispatcher in fetch order.
module bmj_host
  import bmj_pkg::*;
  import bmj_host_pkg::*;
#(
    parameter int DATA_W = 256,
    parameter int N_QP   = 64,
    parameter int N_CONN = 8192
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,
    input logic [63:0] i_time_ns,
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
    output logic [IRQ_VEC_W-1:0] o_irq_vector,
    output logic o_irq_valid,
    input logic i_irq_ready,
    output logic o_rd_valid,
    input logic i_rd_ready,
    output dma_rd_req_t o_rd_req,
    input logic i_rdd_valid,
    input logic [DATA_W-1:0] i_rdd_data,
    input logic [DATA_W/8-1:0] i_rdd_keep,
    input dma_rd_meta_t i_rdd_meta,
    output logic o_wr_valid,
    input logic i_wr_ready,
    output dma_wr_req_t o_wr_req,
    input logic i_wrr_valid,
    input dma_wr_resp_t i_wrr,
    output logic o_ev_valid,
    input logic i_ev_ready,
    output host_event_t o_ev,
    output logic o_space_ok,
    output logic [N_QP-1:0] o_qp_full,
    output logic o_send_valid,
    input logic i_send_ready,
    output send_req_t o_send,
    input logic i_send_resp_valid,
    input status_e i_send_resp_status,
    output logic o_offer_valid,
    input logic i_offer_ready,
    output rxbuf_offer_t o_offer,
    input logic i_offer_resp_valid,
    input status_e i_offer_status,
    output logic o_raw_post_valid,
    input logic i_raw_post_ready,
    output raw_req_t o_raw_post,
    output logic o_raw_send_valid,
    input logic i_raw_send_ready,
    output raw_req_t o_raw_send,
    input logic i_rx_cpl_valid,
    input cpl_req_t i_rx_cpl,
    input logic i_place_cpl_valid,
    output logic o_place_cpl_ready,
    input cpl_req_t i_place_cpl,
    input logic i_tx_cpl_valid,
    output logic o_tx_cpl_ready,
    input cpl_req_t i_tx_cpl,
    input logic i_conn_cpl_valid,
    output logic o_conn_cpl_ready,
    input cpl_req_t i_conn_cpl,
    input logic i_conn_report_valid,
    input qp_id_t i_conn_report_qp,
    input logic i_exc_cpl_valid,
    output logic o_exc_cpl_ready,
    input cpl_req_t i_exc_cpl,
    input logic i_stats_cpl_valid,
    output logic o_stats_cpl_ready,
    input cpl_req_t i_stats_cpl,
    output logic [STAT_INDEX_W-1:0] o_stat_rd_idx,
    input logic [63:0] i_stat_rd_value,
    input status_t i_status
);


  localparam int N_SRC = 6;
  localparam int SRC_PLACE = 0;
  localparam int SRC_TX = 1;
  localparam int SRC_CONN = 2;
  localparam int SRC_EXC = 3;
  localparam int SRC_LOCAL = 4;
  localparam int SRC_STATS = 5;
  localparam int QPI_W = width_of(N_QP);

  // Completion store sizing. A flagged queue pair can still be handed the
  // entries decided before its flag reached the source: up to six of the send
  // rings, one of the receive rings, two held close reports and one of
  // dispatch, and FLAG_LAG leaves two more. bmj_exc can write up to 31 raw
  // receive entries on RAW_QP's ring for buffers posted before.
  localparam int FLAG_LAG = 12;
  localparam int UNHELD_MAX = 31;
  // The depth also leaves at least TIGHT_MIN entries before the store runs
  // tight, because busy queue pairs whose rings are read keep over a hundred
  // entries waiting for the writer.
  localparam int TIGHT_MIN = 128;

  logic s_bvalid;
  logic s_rvalid;
  logic rd_valid;
  logic wr_valid;
  logic ev_valid;
  logic send_valid;
  logic offer_valid;
  logic raw_post_valid;
  logic raw_send_valid;
  logic irq_valid;
  logic [N_QP-1:0] qp_error;
  logic raw_full_r;
  logic qp_wr_valid;
  qp_wr_t qp_wr;
  logic qp_rd_valid;
  qp_rd_t qp_rd;
  logic [31:0] fetch_rd_data;
  logic [31:0] cpl_rd_data;
  logic [31:0] irq_rd_data;

  logic chunk_valid;
  chunk_info_t chunk;
  logic ent_rd_en;
  logic [1:0] ent_rd_slot;
  logic [SQE_W-1:0] ent;
  logic release_valid;
  chunk_release_t chunk_release;
  logic fetch_err_valid;
  qp_id_t fetch_err_qp;

  logic local_cpl_valid;
  logic admit_valid;
  qp_id_t admit_qp;
  logic local_cpl_ready;
  cpl_req_t local_cpl;
  logic [N_SRC-1:0] src_valid;
  logic [N_SRC-1:0] src_ready;
  cpl_req_t src_cpl[N_SRC];
  logic done_valid;
  qp_id_t done_qp;
  logic write_err_valid;
  qp_id_t write_err_qp;
  qp_id_t err_qp[2];

  bmj_host_regs #(
      .DATA_W(DATA_W),
      .N_QP  (N_QP),
      .N_CONN(N_CONN)
  ) u_regs (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_init_done    (i_init_done),
      .o_cfg          (o_cfg),
      .i_s_awaddr     (i_s_awaddr),
      .i_s_awvalid    (i_s_awvalid),
      .o_s_awready    (o_s_awready),
      .i_s_wdata      (i_s_wdata),
      .i_s_wstrb      (i_s_wstrb),
      .i_s_wvalid     (i_s_wvalid),
      .o_s_wready     (o_s_wready),
      .o_s_bresp      (o_s_bresp),
      .o_s_bvalid     (s_bvalid),
      .i_s_bready     (i_s_bready),
      .i_s_araddr     (i_s_araddr),
      .i_s_arvalid    (i_s_arvalid),
      .o_s_arready    (o_s_arready),
      .o_s_rdata      (o_s_rdata),
      .o_s_rresp      (o_s_rresp),
      .o_s_rvalid     (s_rvalid),
      .i_s_rready     (i_s_rready),
      .o_qp_wr_valid  (qp_wr_valid),
      .o_qp_wr        (qp_wr),
      .o_qp_rd_valid  (qp_rd_valid),
      .o_qp_rd        (qp_rd),
      .i_qp_rd_data   (fetch_rd_data | cpl_rd_data | irq_rd_data),
      .o_stat_rd_idx  (o_stat_rd_idx),
      .i_stat_rd_value(i_stat_rd_value),
      .i_status       (i_status)
  );

  bmj_host_fetch #(
      .DATA_W(DATA_W),
      .N_QP  (N_QP)
  ) u_fetch (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_enable       (o_cfg.enable),
      .i_init_done    (i_init_done),
      .i_error        (qp_error),
      .i_qp_full      (o_qp_full),
      .i_raw_full     (raw_full_r),
      .i_qp_wr_valid  (qp_wr_valid),
      .i_qp_wr        (qp_wr),
      .i_qp_rd_valid  (qp_rd_valid),
      .i_qp_rd        (qp_rd),
      .o_qp_rd_data   (fetch_rd_data),
      .o_rd_valid     (rd_valid),
      .i_rd_ready     (i_rd_ready),
      .o_rd_req       (o_rd_req),
      .i_rdd_valid    (i_rdd_valid),
      .i_rdd_data     (i_rdd_data),
      .i_rdd_keep     (i_rdd_keep),
      .i_rdd_meta     (i_rdd_meta),
      .o_chunk_valid  (chunk_valid),
      .o_chunk        (chunk),
      .i_ent_rd_en    (ent_rd_en),
      .i_ent_rd_slot  (ent_rd_slot),
      .o_ent          (ent),
      .i_release_valid(release_valid),
      .i_release      (chunk_release)
  );

  // Raw commands of every ring complete on RAW_QP's
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      raw_full_r <= 1'b0;
    end else begin
      raw_full_r <= o_qp_full[o_cfg.raw_qp[QPI_W-1:0]];
    end
  end

  bmj_host_disp #(
      .N_QP(N_QP)
  ) u_disp (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_raw_qp         (o_cfg.raw_qp),
      .i_qp_full        (o_qp_full),
      .i_raw_full       (raw_full_r),
      .i_chunk_valid    (chunk_valid),
      .i_chunk          (chunk),
      .o_ent_rd_en      (ent_rd_en),
      .o_ent_rd_slot    (ent_rd_slot),
      .i_ent            (ent),
      .o_release_valid  (release_valid),
      .o_release        (chunk_release),
      .o_err_valid      (fetch_err_valid),
      .o_err_qp         (fetch_err_qp),
      .o_ev_valid       (ev_valid),
      .i_ev_ready       (i_ev_ready),
      .o_ev             (o_ev),
      .o_send_valid     (send_valid),
      .i_send_ready     (i_send_ready),
      .o_send           (o_send),
      .i_send_resp_valid(i_send_resp_valid),
      .i_send_resp_status(i_send_resp_status),
      .o_offer_valid    (offer_valid),
      .i_offer_ready    (i_offer_ready),
      .o_offer          (o_offer),
      .i_offer_resp_valid(i_offer_resp_valid),
      .i_offer_status   (i_offer_status),
      .o_raw_post_valid (raw_post_valid),
      .i_raw_post_ready (i_raw_post_ready),
      .o_raw_post       (o_raw_post),
      .o_raw_send_valid (raw_send_valid),
      .i_raw_send_ready (i_raw_send_ready),
      .o_raw_send       (o_raw_send),
      .o_cpl_valid      (local_cpl_valid),
      .i_cpl_ready      (local_cpl_ready),
      .o_cpl            (local_cpl),
      .o_admit_valid    (admit_valid),
      .o_admit_qp       (admit_qp)
  );

  // Completion sources with a ready
  assign src_valid = {
    i_stats_cpl_valid,
    local_cpl_valid, i_exc_cpl_valid, i_conn_cpl_valid, i_tx_cpl_valid, i_place_cpl_valid
  };
  assign src_cpl[SRC_PLACE] = i_place_cpl;
  assign src_cpl[SRC_TX] = i_tx_cpl;
  assign src_cpl[SRC_CONN] = i_conn_cpl;
  assign src_cpl[SRC_EXC] = i_exc_cpl;
  assign src_cpl[SRC_LOCAL] = local_cpl;
  assign src_cpl[SRC_STATS] = i_stats_cpl;
  assign o_place_cpl_ready = src_ready[SRC_PLACE];
  assign o_tx_cpl_ready = src_ready[SRC_TX];
  assign o_conn_cpl_ready = src_ready[SRC_CONN];
  assign o_exc_cpl_ready = src_ready[SRC_EXC];
  assign local_cpl_ready = src_ready[SRC_LOCAL];
  assign o_stats_cpl_ready = src_ready[SRC_STATS];

  bmj_host_cpl #(
      .N_QP      (N_QP),
      .N_SRC     (N_SRC),
      .OWED_SRC  ((N_SRC'(1) << SRC_CONN) | (N_SRC'(1) << SRC_STATS)),
      .UNHELD_SRC(N_SRC'(1) << SRC_EXC),
      .FLAG_LAG  (FLAG_LAG),
      .UNHELD_MAX(UNHELD_MAX),
      .TIGHT_MIN (TIGHT_MIN)
  ) u_cpl (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_admit_valid (admit_valid),
      .i_admit_qp    (admit_qp),
      .i_report_valid(i_conn_report_valid),
      .i_report_qp   (i_conn_report_qp),
      .i_qp_wr_valid (qp_wr_valid),
      .i_qp_wr       (qp_wr),
      .i_qp_rd_valid (qp_rd_valid),
      .i_qp_rd       (qp_rd),
      .o_qp_rd_data  (cpl_rd_data),
      .i_error       (qp_error),
      .i_rx_cpl_valid(i_rx_cpl_valid),
      .i_rx_cpl      (i_rx_cpl),
      .i_src_valid   (src_valid),
      .o_src_ready   (src_ready),
      .i_src         (src_cpl),
      .o_space_ok    (o_space_ok),
      .o_qp_full     (o_qp_full),
      .o_wr_valid    (wr_valid),
      .i_wr_ready    (i_wr_ready),
      .o_wr_req      (o_wr_req),
      .i_wrr_valid   (i_wrr_valid),
      .i_wrr         (i_wrr),
      .o_done_valid  (done_valid),
      .o_done_qp     (done_qp),
      .o_err_valid   (write_err_valid),
      .o_err_qp      (write_err_qp)
  );

  assign err_qp[0] = fetch_err_qp;
  assign err_qp[1] = write_err_qp;

  bmj_host_irq #(
      .N_QP(N_QP)
  ) u_irq (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_time_ns    (i_time_ns),
      .i_qp_wr_valid(qp_wr_valid),
      .i_qp_wr      (qp_wr),
      .i_qp_rd_valid(qp_rd_valid),
      .i_qp_rd      (qp_rd),
      .o_qp_rd_data (irq_rd_data),
      .i_done_valid (done_valid),
      .i_done_qp    (done_qp),
      .i_err_valid  ({write_err_valid, fetch_err_valid}),
      .i_err_qp     (err_qp),
      .o_error      (qp_error),
      .o_irq_vector (o_irq_vector),
      .o_irq_valid  (irq_valid),
      .i_irq_ready  (i_irq_ready)
  );

  // Nothing is offered while reset is asserted
  assign o_s_bvalid = i_rst_n && s_bvalid;
  assign o_s_rvalid = i_rst_n && s_rvalid;
  assign o_rd_valid = i_rst_n && rd_valid;
  assign o_wr_valid = i_rst_n && wr_valid;
  assign o_ev_valid = i_rst_n && ev_valid;
  assign o_send_valid = i_rst_n && send_valid;
  assign o_offer_valid = i_rst_n && offer_valid;
  assign o_raw_post_valid = i_rst_n && raw_post_valid;
  assign o_raw_send_valid = i_rst_n && raw_send_valid;
  assign o_irq_valid = i_rst_n && irq_valid;

  // Checks
`ifndef SYNTHESIS
  a_no_valid_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !(o_rd_valid || o_wr_valid || o_ev_valid || o_send_valid || o_offer_valid ||
      o_irq_valid));
`endif

endmodule

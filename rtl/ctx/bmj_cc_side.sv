// Side engines of congestion control, fed by the congestion-bank writes
//
// bmj_cc raises a request flag in the bank value it writes, and we take the
// operands from that same write. Every result leaves 45 cycles after its
// request, tagged with the connection, and must come back to bmj_cc through a
// later event of that connection.
module bmj_cc_side
  import bmj_pkg::*;
  import bmj_ctx_pkg::*;
  import bmj_cc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input logic [CONN_W-1:0] i_conn,
    input logic [INC_W-1:0] i_inc,
    input cong_t i_cong,
    output logic o_valid,
    output logic [CONN_W-1:0] o_conn,
    output logic [INC_W-1:0] o_inc,
    output cc_result_t o_result
);

  // Engine latencies; the alignment assertions below catch a mismatch
  localparam int K_LATENCY = 19;
  localparam int TARGET_LATENCY = 45;
  localparam int DCTCP_LATENCY = 19;
  localparam int SIDE_LATENCY = TARGET_LATENCY;
  localparam int K_PAD = SIDE_LATENCY - K_LATENCY;
  localparam int DCTCP_PAD = SIDE_LATENCY - DCTCP_LATENCY;

  logic request;
  logic want_k;
  logic want_target;
  logic want_alpha;

  assign want_k = i_valid && i_cong.cubic_req_k;
  assign want_target = i_valid && i_cong.cubic_req_target;
  assign want_alpha = i_valid && i_cong.dctcp_req_alpha;
  assign request = want_k || want_target || want_alpha;

  // Request tags
  logic valid_r[SIDE_LATENCY];
  logic [2:0] kinds_r[SIDE_LATENCY];
  logic [CONN_W-1:0] conn_r[SIDE_LATENCY];
  logic [INC_W-1:0] inc_r[SIDE_LATENCY];
  logic [3:0] gen_r[SIDE_LATENCY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < SIDE_LATENCY; i++) begin
        valid_r[i] <= 1'b0;
      end
    end else begin
      valid_r[0] <= request;
      for (int i = 1; i < SIDE_LATENCY; i++) begin
        valid_r[i] <= valid_r[i-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    kinds_r[0] <= {want_k, want_target, want_alpha};
    conn_r[0]  <= i_conn;
    inc_r[0]   <= i_inc;
    gen_r[0]   <= i_cong.cubic_gen;
    for (int i = 1; i < SIDE_LATENCY; i++) begin
      kinds_r[i] <= kinds_r[i-1];
      conn_r[i]  <= conn_r[i-1];
      inc_r[i]   <= inc_r[i-1];
      gen_r[i]   <= gen_r[i-1];
    end
  end

  // Engines
  logic k_valid;
  logic [31:0] k_wmax;
  logic [15:0] k_value;
  logic target_valid;
  logic [31:0] target_wnow;
  logic [31:0] target_cnt;
  logic dctcp_valid;
  logic [15:0] dctcp_alpha;

  bmj_cc_cubic_k u_k (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (want_k),
      .i_wmax_raw (i_cong.cubic_wmax),
      .i_fast_conv(i_cong.cubic_fast_conv),
      .i_ssthresh (i_cong.ssthresh),
      .i_mss      (i_cong.cc_mss),
      .o_valid    (k_valid),
      .o_wmax     (k_wmax),
      .o_k        (k_value)
  );

  bmj_cc_cubic_target u_target (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (want_target),
      .i_tick    (i_cong.cubic_req_tick),
      .i_srtt_us8(i_cong.srtt_us8),
      .i_k       (i_cong.cubic_k),
      .i_wmax    (i_cong.cubic_wmax),
      .i_cwnd    (i_cong.cwnd),
      .i_mss     (i_cong.cc_mss),
      .o_valid   (target_valid),
      .o_wnow    (target_wnow),
      .o_cnt     (target_cnt)
  );

  bmj_cc_dctcp u_dctcp (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (want_alpha),
      .i_alpha      (i_cong.dctcp_alpha),
      .i_ce_bytes   (i_cong.dctcp_ce_bytes),
      .i_total_bytes(i_cong.dctcp_total_bytes),
      .o_valid      (dctcp_valid),
      .o_alpha      (dctcp_alpha)
  );

  // Align the shorter engines
  logic [31:0] k_wmax_r[K_PAD];
  logic [15:0] k_value_r[K_PAD];
  logic [15:0] alpha_r[DCTCP_PAD];

  always_ff @(posedge i_clk) begin
    k_wmax_r[0]  <= k_wmax;
    k_value_r[0] <= k_value;
    for (int i = 1; i < K_PAD; i++) begin
      k_wmax_r[i]  <= k_wmax_r[i-1];
      k_value_r[i] <= k_value_r[i-1];
    end
    alpha_r[0] <= dctcp_alpha;
    for (int i = 1; i < DCTCP_PAD; i++) begin
      alpha_r[i] <= alpha_r[i-1];
    end
  end

  // Result
  logic [2:0] kinds;

  assign kinds   = kinds_r[SIDE_LATENCY-1];
  assign o_valid = valid_r[SIDE_LATENCY-1];
  assign o_conn  = conn_r[SIDE_LATENCY-1];
  assign o_inc   = inc_r[SIDE_LATENCY-1];

  always_comb begin
    o_result = '0;
    o_result.gen = gen_r[SIDE_LATENCY-1];
    o_result.k_valid = kinds[2];
    o_result.wmax = k_wmax_r[K_PAD-1];
    o_result.k = k_value_r[K_PAD-1];
    o_result.target_valid = kinds[1];
    o_result.wnow = target_wnow;
    o_result.cnt = target_cnt;
    o_result.alpha_valid = kinds[0];
    o_result.alpha = alpha_r[DCTCP_PAD-1];
  end

`ifndef SYNTHESIS
  a_k_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      k_valid |-> ##K_PAD (o_valid && o_result.k_valid));

  a_target_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      target_valid == (o_valid && o_result.target_valid));

  a_dctcp_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dctcp_valid |-> ##DCTCP_PAD (o_valid && o_result.alpha_valid));
`endif

endmodule

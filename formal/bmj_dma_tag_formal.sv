// Formal harness for the read tags of bmj_dma_rd: no tag issued twice or lost
module bmj_dma_tag_formal
  import bmj_pkg::*;
#(
    parameter  int DATA_W  = 256,
    parameter  int N_RTAG  = 2,
    parameter  int N_RDQ   = 2,
    localparam int KEEP_W  = DATA_W / 8,
    localparam int TAG_W   = width_of(N_RTAG),
    localparam int COUNT_W = $clog2(N_RTAG + 1)
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic        [ N_RDQ-1:0] i_rd_valid,
    input dma_rd_req_t [ N_RDQ-1:0] i_rd_req,
    input logic                     i_m_arready,
    input logic        [ TAG_W-1:0] i_m_rid,
    input logic        [DATA_W-1:0] i_m_rdata,
    input logic        [       1:0] i_m_rresp,
    input logic                     i_m_rvalid
);

  logic [N_RDQ-1:0] rd_ready;
  logic [N_RDQ-1:0] rdd_valid;
  logic [DATA_W-1:0] rdd_data;
  logic [KEEP_W-1:0] rdd_keep;
  dma_rd_meta_t rdd_meta;
  logic [AXI_ID_W-1:0] arid;
  logic [63:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arvalid;
  logic rready;
  logic rlast;
  logic [COUNT_W-1:0] tags_used;

  bmj_dma_rd #(
      .DATA_W(DATA_W),
      .N_RTAG(N_RTAG),
      .N_RDQ (N_RDQ)
  ) u_rd (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rd_valid (i_rd_valid),
      .o_rd_ready (rd_ready),
      .i_rd_req   (i_rd_req),
      .o_rdd_valid(rdd_valid),
      .o_rdd_data (rdd_data),
      .o_rdd_keep (rdd_keep),
      .o_rdd_meta (rdd_meta),
      .o_m_arid   (arid),
      .o_m_araddr (araddr),
      .o_m_arlen  (arlen),
      .o_m_arsize (arsize),
      .o_m_arburst(arburst),
      .o_m_arvalid(arvalid),
      .i_m_arready(i_m_arready),
      .i_m_rid    (AXI_ID_W'(i_m_rid)),
      .i_m_rdata  (i_m_rdata),
      .i_m_rresp  (i_m_rresp),
      .i_m_rlast  (rlast),
      .i_m_rvalid (i_m_rvalid),
      .o_m_rready (rready),
      .o_tags_used(tags_used)
  );

  // Memory: beats still owed per ID, any order between IDs
  logic [N_RTAG-1:0][8:0] owed_r;
  logic ar_fire;
  logic r_fire;

  assign ar_fire = arvalid && i_m_arready;
  assign r_fire  = i_m_rvalid && rready;
  assign rlast   = (owed_r[i_m_rid] == 9'd1);

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < N_RTAG; t++) begin
      if (!i_rst_n) begin
        owed_r[t] <= '0;
      end else if (ar_fire && (int'(arid) == t)) begin
        owed_r[t] <= 9'(arlen) + 1'b1;
      end else if (r_fire && (int'(i_m_rid) == t)) begin
        owed_r[t] <= owed_r[t] - 1'b1;
      end
    end
  end

  // Tags taken from the free list and not yet back
  logic [ N_RTAG-1:0] out_r;
  logic [COUNT_W-1:0] out_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_r <= '0;
    end else begin
      for (int t = 0; t < N_RTAG; t++) begin
        if (u_rd.tag_pop && (int'(u_rd.tag_head) == t)) begin
          out_r[t] <= 1'b1;
        end else if (u_rd.clear_valid_r && (int'(u_rd.clear_tag_r) == t)) begin
          out_r[t] <= 1'b0;
        end
      end
    end
  end

  // Tags issued at least once, for the cover of a second issue
  logic [N_RTAG-1:0] used_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r <= '0;
    end else if (u_rd.tag_pop) begin
      used_r[u_rd.tag_head] <= 1'b1;
    end
  end

  always_comb begin
    out_count = '0;
    for (int t = 0; t < N_RTAG; t++) begin
      out_count = out_count + COUNT_W'(out_r[t]);
    end
  end

  // Environment
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  m_reset :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);
  m_r_owed :
  assume property (@(posedge i_clk) !i_m_rvalid || (owed_r[i_m_rid] != '0));
  m_r_ok :
  assume property (@(posedge i_clk) i_m_rresp == 2'b00);

  for (genvar q = 0; q < N_RDQ; q++) begin : g_client
    // Short requests near a 4 KB boundary, held until taken
    m_len :
    assume property (@(posedge i_clk)
        !i_rd_valid[q] || ((i_rd_req[q].len != '0) && (i_rd_req[q].len <= 16'd48)));
    m_addr :
    assume property (@(posedge i_clk)
        !i_rd_valid[q] || ((i_rd_req[q].addr[63:12] == '0) && (i_rd_req[q].addr[11:6] == '1)));
    logic held_r;
    dma_rd_req_t req_r;

    always_ff @(posedge i_clk) begin
      held_r <= i_rst_n && i_rd_valid[q] && !rd_ready[q];
      req_r  <= i_rd_req[q];
    end

    m_hold :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
        !held_r || (i_rd_valid[q] && (i_rd_req[q] == req_r)));
  end

  // Checks for the proof
  f_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !u_rd.tag_pop || !out_r[u_rd.tag_head]);
  f_conserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !u_rd.tags_ready_r || (int'(u_rd.tag_free_count) + int'(out_count) == N_RTAG));
  f_id_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !ar_fire || (owed_r[arid[TAG_W-1:0]] == '0));
  f_id_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !arvalid || (int'(arid) < N_RTAG));

  c_reuse :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_rd.tag_pop && used_r[u_rd.tag_head]);
  c_all_out :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) out_r == '1);

  // Checks for simulation
`ifndef SYNTHESIS
  a_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_rd.tag_pop |-> !out_r[u_rd.tag_head]);
  a_conserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_rd.tags_ready_r |-> (int'(u_rd.tag_free_count) + int'(out_count) == N_RTAG));
  a_id_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_fire |-> (owed_r[arid[TAG_W-1:0]] == '0));
  a_id_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arvalid |-> (int'(arid) < N_RTAG));
`endif

endmodule

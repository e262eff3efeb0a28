// Bank forwarding of the context pipeline (F)
//
// We replace the RAM data of the event in F, bank by bank, with the newest
// write of the same connection: the write in W, or one of the two writes
// before it, which the RAM read in R1 did not see.
module bmj_ctx_fwd
  import bmj_pkg::*;
  import bmj_ctx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input conn_id_t i_w_conn,
    input logic i_tmpl_wr,
    input logic i_rxs_wr,
    input logic i_cong_wr,
    input logic i_txs_wr,
    input tmpl_t i_w_tmpl,
    input rxs_t i_w_rxs,
    input cong_t i_w_cong,
    input txs_t i_w_txs,
    input logic i_f_valid,
    input logic i_f_has_conn,
    input conn_id_t i_f_conn,
    input tmpl_t i_ram_tmpl,
    input rxs_t i_ram_rxs,
    input cong_t i_ram_cong,
    input txs_t i_ram_txs,
    output tmpl_t o_f_tmpl,
    output rxs_t o_f_rxs,
    output cong_t o_f_cong,
    output txs_t o_f_txs
);

  // Bank write of one cycle, kept for forwarding
  typedef struct packed {
    conn_id_t conn;
    logic tmpl_we;
    logic rxs_we;
    logic cong_we;
    logic txs_we;
    tmpl_t tmpl;
    rxs_t rxs;
    cong_t cong;
    txs_t txs;
  } wb_t;

  wb_t  w_wb;
  wb_t  wb1_r;
  wb_t  wb2_r;
  logic fwd_w;
  logic fwd_wb1;
  logic fwd_wb2;

  always_comb begin
    w_wb.conn = i_w_conn;
    w_wb.tmpl_we = i_tmpl_wr;
    w_wb.rxs_we = i_rxs_wr;
    w_wb.cong_we = i_cong_wr;
    w_wb.txs_we = i_txs_wr;
    w_wb.tmpl = i_w_tmpl;
    w_wb.rxs = i_w_rxs;
    w_wb.cong = i_w_cong;
    w_wb.txs = i_w_txs;
  end

  // Writes one and two cycles after W
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb1_r.tmpl_we <= 1'b0;
      wb1_r.rxs_we  <= 1'b0;
      wb1_r.cong_we <= 1'b0;
      wb1_r.txs_we  <= 1'b0;
      wb2_r.tmpl_we <= 1'b0;
      wb2_r.rxs_we  <= 1'b0;
      wb2_r.cong_we <= 1'b0;
      wb2_r.txs_we  <= 1'b0;
    end else begin
      wb1_r.tmpl_we <= w_wb.tmpl_we;
      wb1_r.rxs_we  <= w_wb.rxs_we;
      wb1_r.cong_we <= w_wb.cong_we;
      wb1_r.txs_we  <= w_wb.txs_we;
      wb2_r.tmpl_we <= wb1_r.tmpl_we;
      wb2_r.rxs_we  <= wb1_r.rxs_we;
      wb2_r.cong_we <= wb1_r.cong_we;
      wb2_r.txs_we  <= wb1_r.txs_we;
    end
  end

  always_ff @(posedge i_clk) begin
    wb1_r.conn <= w_wb.conn;
    wb1_r.tmpl <= w_wb.tmpl;
    wb1_r.rxs  <= w_wb.rxs;
    wb1_r.cong <= w_wb.cong;
    wb1_r.txs  <= w_wb.txs;
    wb2_r.conn <= wb1_r.conn;
    wb2_r.tmpl <= wb1_r.tmpl;
    wb2_r.rxs  <= wb1_r.rxs;
    wb2_r.cong <= wb1_r.cong;
    wb2_r.txs  <= wb1_r.txs;
  end

  // Newest first

  assign fwd_w   = i_f_has_conn && (w_wb.conn == i_f_conn);
  assign fwd_wb1 = i_f_has_conn && (wb1_r.conn == i_f_conn);
  assign fwd_wb2 = i_f_has_conn && (wb2_r.conn == i_f_conn);

  always_comb begin
    o_f_tmpl = i_ram_tmpl;
    if (fwd_w && w_wb.tmpl_we) begin
      o_f_tmpl = w_wb.tmpl;
    end else if (fwd_wb1 && wb1_r.tmpl_we) begin
      o_f_tmpl = wb1_r.tmpl;
    end else if (fwd_wb2 && wb2_r.tmpl_we) begin
      o_f_tmpl = wb2_r.tmpl;
    end

    o_f_rxs = i_ram_rxs;
    if (fwd_w && w_wb.rxs_we) begin
      o_f_rxs = w_wb.rxs;
    end else if (fwd_wb1 && wb1_r.rxs_we) begin
      o_f_rxs = wb1_r.rxs;
    end else if (fwd_wb2 && wb2_r.rxs_we) begin
      o_f_rxs = wb2_r.rxs;
    end

    o_f_cong = i_ram_cong;
    if (fwd_w && w_wb.cong_we) begin
      o_f_cong = w_wb.cong;
    end else if (fwd_wb1 && wb1_r.cong_we) begin
      o_f_cong = wb1_r.cong;
    end else if (fwd_wb2 && wb2_r.cong_we) begin
      o_f_cong = wb2_r.cong;
    end

    o_f_txs = i_ram_txs;
    if (fwd_w && w_wb.txs_we) begin
      o_f_txs = w_wb.txs;
    end else if (fwd_wb1 && wb1_r.txs_we) begin
      o_f_txs = wb1_r.txs;
    end else if (fwd_wb2 && wb2_r.txs_we) begin
      o_f_txs = wb2_r.txs;
    end
  end

  // Checks
`ifndef SYNTHESIS
  logic f_conn;

  assign f_conn = i_f_valid && i_f_has_conn;

  // Forwarding has one source at most, and the newest write wins

  a_fwd_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) f_conn |-> $onehot0(
      {
        fwd_w && (w_wb.tmpl_we || w_wb.rxs_we || w_wb.cong_we || w_wb.txs_we),
        fwd_wb1 && (wb1_r.tmpl_we || wb1_r.rxs_we || wb1_r.cong_we || wb1_r.txs_we),
        fwd_wb2 && (wb2_r.tmpl_we || wb2_r.rxs_we || wb2_r.cong_we || wb2_r.txs_we)
      }
  ));
  a_fwd_w_rxs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (f_conn && fwd_w && w_wb.rxs_we) |-> (o_f_rxs == i_w_rxs));
  a_fwd_w_txs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (f_conn && fwd_w && w_wb.txs_we) |-> (o_f_txs == i_w_txs));
`endif

endmodule

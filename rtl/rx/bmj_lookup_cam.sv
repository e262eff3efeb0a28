// Overflow CAM of the connection lookup, with a lookup and an engine search port
module bmj_lookup_cam
  import bmj_pkg::*;
#(
    parameter  int DEPTH   = CAM_DEPTH,
    localparam int INDEX_W = width_of(DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    input  tuple_t   i_lk_key,
    output logic     o_lk_hit,
    output conn_id_t o_lk_conn,
    output inc_t     o_lk_inc,

    input  tuple_t                 i_eng_key,
    output logic                   o_eng_hit,
    output logic     [INDEX_W-1:0] o_eng_index,
    output conn_id_t               o_eng_conn,
    output inc_t                   o_eng_inc,

    output logic               o_full,
    output logic [INDEX_W-1:0] o_free_index,

    input logic                   i_wr_en,
    input logic     [INDEX_W-1:0] i_wr_index,
    input tuple_t                 i_wr_key,
    input conn_id_t               i_wr_conn,
    input inc_t                   i_wr_inc,

    input logic               i_clr_en,
    input logic [INDEX_W-1:0] i_clr_index
);

  logic [DEPTH-1:0] valid_r;
  tuple_t [DEPTH-1:0] key_r;
  conn_id_t conn_r[DEPTH];
  inc_t inc_r[DEPTH];

  logic [DEPTH-1:0] lk_match;
  logic [DEPTH-1:0] lk_match_r;
  logic [DEPTH-1:0] eng_match;
  logic [DEPTH-1:0] eng_match_r;

  logic lk_hit_nxt;
  conn_id_t lk_conn_nxt;
  inc_t lk_inc_nxt;
  logic eng_hit_nxt;
  logic [INDEX_W-1:0] eng_index_nxt;
  conn_id_t eng_conn_nxt;
  inc_t eng_inc_nxt;
  logic full_nxt;
  logic [INDEX_W-1:0] free_index_nxt;

  // Entries
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      if (i_wr_en) begin
        valid_r[i_wr_index] <= 1'b1;
      end
      if (i_clr_en) begin
        valid_r[i_clr_index] <= 1'b0;
      end
    end
  end

  // A cleared entry keeps its key and owner. The select stage below reads them
  // one cycle after the compare, so a lookup that matched just before the clear
  // still returns the owner it matched.
  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      key_r[i_wr_index]  <= i_wr_key;
      conn_r[i_wr_index] <= i_wr_conn;
      inc_r[i_wr_index]  <= i_wr_inc;
    end
  end

  // Compare
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      lk_match[i]  = valid_r[i] && (key_r[i] == i_lk_key);
      eng_match[i] = valid_r[i] && (key_r[i] == i_eng_key);
    end
  end

  always_ff @(posedge i_clk) begin
    lk_match_r  <= lk_match;
    eng_match_r <= eng_match;
  end

  // Select
  always_comb begin
    lk_hit_nxt  = |lk_match_r;
    lk_conn_nxt = '0;
    lk_inc_nxt  = '0;
    for (int i = 0; i < DEPTH; i++) begin
      lk_conn_nxt = lk_conn_nxt | (lk_match_r[i] ? conn_r[i] : '0);
      lk_inc_nxt  = lk_inc_nxt | (lk_match_r[i] ? inc_r[i] : '0);
    end
  end

  always_comb begin
    eng_hit_nxt   = |eng_match_r;
    eng_index_nxt = '0;
    eng_conn_nxt  = '0;
    eng_inc_nxt   = '0;
    for (int i = 0; i < DEPTH; i++) begin
      eng_index_nxt = eng_index_nxt | (eng_match_r[i] ? INDEX_W'(i) : '0);
      eng_conn_nxt  = eng_conn_nxt | (eng_match_r[i] ? conn_r[i] : '0);
      eng_inc_nxt   = eng_inc_nxt | (eng_match_r[i] ? inc_r[i] : '0);
    end
  end

  // Free entry
  always_comb begin
    full_nxt = &valid_r;
    free_index_nxt = '0;
    for (int i = DEPTH - 1; i >= 0; i--) begin
      if (!valid_r[i]) begin
        free_index_nxt = INDEX_W'(i);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_lk_hit <= lk_hit_nxt;
    o_lk_conn <= lk_conn_nxt;
    o_lk_inc <= lk_inc_nxt;
    o_eng_hit <= eng_hit_nxt;
    o_eng_index <= eng_index_nxt;
    o_eng_conn <= eng_conn_nxt;
    o_eng_inc <= eng_inc_nxt;
    o_full <= full_nxt;
    o_free_index <= free_index_nxt;
  end

  // Checks
`ifndef SYNTHESIS
  a_write_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> !valid_r[i_wr_index]);
  a_clear_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clr_en |-> valid_r[i_clr_index]);
  a_write_clear_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_wr_en && i_clr_en));
  a_lookup_one_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(lk_match));
  a_engine_one_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(eng_match));
  for (genvar i = 0; i < DEPTH; i++) begin : g_unique
    a_unique_key :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_wr_en |-> !(valid_r[i] && (key_r[i] == i_wr_key)));
  end
`endif

endmodule

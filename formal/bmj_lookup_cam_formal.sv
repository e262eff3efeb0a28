// Formal harness for bmj_lookup_cam: a held key is found with its owner, and only once
module bmj_lookup_cam_formal
  import bmj_pkg::*;
#(
    parameter  int DEPTH   = 4,
    parameter  int KEY_W   = 3,
    localparam int INDEX_W = width_of(DEPTH)
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic     [  KEY_W-1:0] i_lk_key,
    input logic     [  KEY_W-1:0] i_eng_key,
    input logic                   i_wr_en,
    input logic     [INDEX_W-1:0] i_wr_index,
    input logic     [  KEY_W-1:0] i_wr_key,
    input conn_id_t               i_wr_conn,
    input inc_t                   i_wr_inc,
    input logic                   i_clr_en,
    input logic     [INDEX_W-1:0] i_clr_index
);

  // Keys
  // The CAM only compares keys for equality, so KEY_W bits give more distinct
  // keys than the table and its three ports can hold at once.
  function automatic tuple_t key(input logic [KEY_W-1:0] value);
    return tuple_t'($bits(tuple_t)'(value));
  endfunction

  logic lk_hit;
  conn_id_t lk_conn;
  inc_t lk_inc;
  logic eng_hit;
  logic [INDEX_W-1:0] eng_index;
  conn_id_t eng_conn;
  inc_t eng_inc;
  logic full;
  logic [INDEX_W-1:0] free_index;

  bmj_lookup_cam #(
      .DEPTH(DEPTH)
  ) u_cam (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_lk_key    (key(i_lk_key)),
      .o_lk_hit    (lk_hit),
      .o_lk_conn   (lk_conn),
      .o_lk_inc    (lk_inc),
      .i_eng_key   (key(i_eng_key)),
      .o_eng_hit   (eng_hit),
      .o_eng_index (eng_index),
      .o_eng_conn  (eng_conn),
      .o_eng_inc   (eng_inc),
      .o_full      (full),
      .o_free_index(free_index),
      .i_wr_en     (i_wr_en),
      .i_wr_index  (i_wr_index),
      .i_wr_key    (key(i_wr_key)),
      .i_wr_conn   (i_wr_conn),
      .i_wr_inc    (i_wr_inc),
      .i_clr_en    (i_clr_en),
      .i_clr_index (i_clr_index)
  );

  // Shadow table
  logic [DEPTH-1:0] valid_r;
  logic [DEPTH-1:0][KEY_W-1:0] key_r;
  conn_id_t [DEPTH-1:0] conn_r;
  inc_t [DEPTH-1:0] inc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      if (i_wr_en) begin
        valid_r[i_wr_index] <= 1'b1;
        key_r[i_wr_index]   <= i_wr_key;
        conn_r[i_wr_index]  <= i_wr_conn;
        inc_r[i_wr_index]   <= i_wr_inc;
      end
      if (i_clr_en) begin
        valid_r[i_clr_index] <= 1'b0;
      end
    end
  end

  // Expected answers, two cycles after the key
  logic lk_hit_exp;
  logic [INDEX_W-1:0] lk_index_exp;
  logic eng_hit_exp;
  logic [INDEX_W-1:0] eng_index_exp;
  logic wr_dup;

  always_comb begin
    lk_hit_exp = 1'b0;
    lk_index_exp = '0;
    eng_hit_exp = 1'b0;
    eng_index_exp = '0;
    wr_dup = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      if (valid_r[i] && (key_r[i] == i_lk_key)) begin
        lk_hit_exp   = 1'b1;
        lk_index_exp = INDEX_W'(i);
      end
      if (valid_r[i] && (key_r[i] == i_eng_key)) begin
        eng_hit_exp   = 1'b1;
        eng_index_exp = INDEX_W'(i);
      end
      if (valid_r[i] && (key_r[i] == i_wr_key)) begin
        wr_dup = 1'b1;
      end
    end
  end

  logic [1:0] live_r;
  logic [1:0] lk_hit_exp_r;
  logic [1:0][INDEX_W-1:0] lk_index_exp_r;
  logic [1:0][$bits(conn_id_t)+$bits(inc_t)-1:0] lk_owner_exp_r;
  logic [1:0] eng_hit_exp_r;
  logic [1:0][INDEX_W-1:0] eng_index_exp_r;
  logic [1:0][$bits(conn_id_t)+$bits(inc_t)-1:0] eng_owner_exp_r;
  logic [DEPTH-1:0] valid_d1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else begin
      live_r <= {live_r[0], 1'b1};
    end
    lk_hit_exp_r <= {lk_hit_exp_r[0], lk_hit_exp};
    lk_index_exp_r <= {lk_index_exp_r[0], lk_index_exp};
    lk_owner_exp_r <= {lk_owner_exp_r[0], conn_r[lk_index_exp], inc_r[lk_index_exp]};
    eng_hit_exp_r <= {eng_hit_exp_r[0], eng_hit_exp};
    eng_index_exp_r <= {eng_index_exp_r[0], eng_index_exp};
    eng_owner_exp_r <= {eng_owner_exp_r[0], conn_r[eng_index_exp], inc_r[eng_index_exp]};
    valid_d1_r <= valid_r;
  end

  // Environment, as the lookup engine drives it
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  m_reset :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);
  m_write_free :
  assume property (@(posedge i_clk) !i_wr_en || !valid_r[i_wr_index]);
  m_write_new_key :
  assume property (@(posedge i_clk) !i_wr_en || !wr_dup);
  m_clear_valid :
  assume property (@(posedge i_clk) !i_clr_en || valid_r[i_clr_index]);
  m_write_clear_apart :
  assume property (@(posedge i_clk) !(i_wr_en && i_clr_en));

  // Checks for the proof
  f_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !live_r[1] || ((lk_hit == lk_hit_exp_r[1]) &&
                     (!lk_hit || ({lk_conn, lk_inc} == lk_owner_exp_r[1]))));
  f_engine :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !live_r[1] || ((eng_hit == eng_hit_exp_r[1]) &&
                     (!eng_hit || ((eng_index == eng_index_exp_r[1]) &&
                                   ({eng_conn, eng_inc} == eng_owner_exp_r[1])))));
  f_one_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((u_cam.lk_match & (u_cam.lk_match - 1'b1)) == '0) &&
      ((u_cam.eng_match & (u_cam.eng_match - 1'b1)) == '0));
  f_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !live_r[0] || ((full == (&valid_d1_r)) && (full || !valid_d1_r[free_index])));

  c_clear_then_hit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      live_r[1] && lk_hit && !valid_r[lk_index_exp_r[1]] && i_wr_en);
  c_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) full && eng_hit && lk_hit);

  // Checks for simulation
`ifndef SYNTHESIS
  a_lookup_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (live_r[1] && lk_hit_exp_r[1]) |-> (lk_hit && ({lk_conn, lk_inc} == lk_owner_exp_r[1])));
  a_lookup_miss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (live_r[1] && !lk_hit_exp_r[1]) |-> !lk_hit);
  a_engine_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (live_r[1] && eng_hit_exp_r[1]) |->
      (eng_hit && (eng_index == eng_index_exp_r[1]) && ({eng_conn, eng_inc} == eng_owner_exp_r[1])));
  a_engine_miss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (live_r[1] && !eng_hit_exp_r[1]) |-> !eng_hit);
  a_one_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      u_cam.lk_match
  ) && $onehot0(
      u_cam.eng_match
  ));
  a_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live_r[0] |-> (full == (&valid_d1_r)));
  a_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (live_r[0] && !full) |-> !valid_d1_r[free_index]);
`endif

endmodule

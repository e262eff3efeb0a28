// One direction of the per-connection counters
//
// Every operation reads its connection's word, adds its amounts and writes the
// word back four cycles after it arrives. Low halves add in the stage after the
// read and high halves take their carries one stage later, so no stage holds
// more than one 32-bit add. The read misses the writes of up to four operations
// ahead, so we compare IDs one stage early and forward the newest result, the
// low half from the stage that computed it and the high half a cycle later.
module bmj_stats_lane
  import bmj_pkg::*;
  import bmj_stats_pkg::*;
#(
    parameter int N_CONN = 8192,
    localparam int ID_W = width_of(N_CONN)
) (
    input logic i_clk,
    input logic i_rst_n,
    output logic o_init_done,
    input logic i_op_valid,
    input count_op_t i_op,
    output logic o_valid,
    output logic [ID_W-1:0] o_id,
    output conn_count_t o_count
);

  localparam int COUNT_W = $bits(conn_count_t);
  localparam int AHEAD = 4;

  typedef struct packed {
    logic [ID_W-1:0] id;
    logic clear;
    logic seg;
    logic [15:0] bytes;
    logic mark;
  } lane_op_t;

  // Stage registers: M waits for the RAM, L adds low halves, H adds high
  // halves, W writes, and D1 and D2 keep the last two writes (D2 is only
  // ever forwarded, so its match is taken from D1 a cycle earlier)
  logic m_valid_r;
  lane_op_t m_op_r;
  logic l_valid_r;
  lane_op_t l_op_r;
  logic [AHEAD:1] l_match_r;
  logic h_valid_r;
  logic [ID_W-1:0] h_id_r;
  logic h_clear_r;
  logic h_high_from_w_r;
  logic [31:0] h_segs_low_r;
  logic [31:0] h_bytes_low_r;
  logic h_segs_carry_r;
  logic h_bytes_carry_r;
  logic [31:0] h_segs_high_r;
  logic [31:0] h_bytes_high_r;
  logic [31:0] h_marked_r;
  logic w_valid_r;
  logic [ID_W-1:0] w_id_r;
  conn_count_t w_count_r;
  logic d1_valid_r;
  logic [ID_W-1:0] d1_id_r;
  conn_count_t d1_count_r;
  conn_count_t d2_count_r;

  // Initialization sweep
  logic sweep_r;
  logic [ID_W-1:0] sweep_id_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r <= 1'b1;
      sweep_id_r <= '0;
    end else if (sweep_r) begin
      sweep_id_r <= sweep_id_r + 1'b1;
      if (int'(sweep_id_r) == N_CONN - 1) begin
        sweep_r <= 1'b0;
      end
    end
  end

  assign o_init_done = !sweep_r;

  // Counter RAM
  logic ram_wr_en;
  logic [ID_W-1:0] ram_wr_addr;
  conn_count_t ram_wr_data;
  conn_count_t ram_rd_data;
  lane_op_t in_op;

  assign in_op.id = ID_W'(i_op.id);
  assign in_op.clear = i_op.clear;
  assign in_op.seg = i_op.seg;
  assign in_op.bytes = i_op.bytes;
  assign in_op.mark = i_op.mark;

  assign ram_wr_en = sweep_r || w_valid_r;
  assign ram_wr_addr = sweep_r ? sweep_id_r : w_id_r;
  assign ram_wr_data = sweep_r ? '0 : w_count_r;

  bmj_ram_1r1w #(
      .WIDTH  (COUNT_W),
      .DEPTH  (N_CONN),
      .OUT_REG(1)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (ram_wr_en),
      .i_wr_addr(ram_wr_addr),
      .i_wr_data(ram_wr_data),
      .i_rd_en  (i_op_valid),
      .i_rd_addr(in_op.id),
      .o_rd_data(ram_rd_data)
  );

  // M: compare with the operations that will be ahead at L
  logic [AHEAD:1] m_match;

  assign m_match[1] = l_valid_r && (l_op_r.id == m_op_r.id);
  assign m_match[2] = h_valid_r && (h_id_r == m_op_r.id);
  assign m_match[3] = w_valid_r && (w_id_r == m_op_r.id);
  assign m_match[4] = d1_valid_r && (d1_id_r == m_op_r.id);

  // L: newest base, then the low adds
  logic [31:0] base_segs_low;
  logic [31:0] base_bytes_low;
  logic [31:0] base_segs_high;
  logic [31:0] base_bytes_high;
  logic [31:0] base_marked;
  logic [32:0] segs_low_sum;
  logic [32:0] bytes_low_sum;

  always_comb begin
    conn_count_t older;
    if (l_match_r[2]) begin
      older = w_count_r;
    end else if (l_match_r[3]) begin
      older = d1_count_r;
    end else if (l_match_r[4]) begin
      older = d2_count_r;
    end else begin
      older = ram_rd_data;
    end
    base_segs_high = older.segs[63:32];
    base_bytes_high = older.bytes[63:32];
    if (l_match_r[1]) begin
      base_segs_low = h_segs_low_r;
      base_bytes_low = h_bytes_low_r;
      base_marked = h_marked_r;
    end else begin
      base_segs_low = older.segs[31:0];
      base_bytes_low = older.bytes[31:0];
      base_marked = older.marked;
    end
  end

  assign segs_low_sum = {1'b0, base_segs_low} + 33'(l_op_r.seg);
  assign bytes_low_sum = {1'b0, base_bytes_low} + 33'(l_op_r.bytes);

  // H: the operation just ahead has its high halves in W by now
  logic [31:0] h_segs_high_base;
  logic [31:0] h_bytes_high_base;

  assign h_segs_high_base = h_high_from_w_r ? w_count_r.segs[63:32] : h_segs_high_r;
  assign h_bytes_high_base = h_high_from_w_r ? w_count_r.bytes[63:32] : h_bytes_high_r;

  // Valid bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m_valid_r  <= 1'b0;
      l_valid_r  <= 1'b0;
      h_valid_r  <= 1'b0;
      w_valid_r  <= 1'b0;
      d1_valid_r <= 1'b0;
    end else begin
      m_valid_r  <= i_op_valid;
      l_valid_r  <= m_valid_r;
      h_valid_r  <= l_valid_r;
      w_valid_r  <= h_valid_r;
      d1_valid_r <= w_valid_r;
    end
  end

  // Data path
  always_ff @(posedge i_clk) begin
    m_op_r <= in_op;

    l_op_r <= m_op_r;
    l_match_r <= m_match;

    h_id_r <= l_op_r.id;
    h_clear_r <= l_op_r.clear;
    h_high_from_w_r <= l_match_r[1];
    h_segs_high_r <= base_segs_high;
    h_bytes_high_r <= base_bytes_high;
    if (l_op_r.clear) begin
      h_segs_low_r <= '0;
      h_bytes_low_r <= '0;
      h_segs_carry_r <= 1'b0;
      h_bytes_carry_r <= 1'b0;
      h_marked_r <= '0;
    end else begin
      {h_segs_carry_r, h_segs_low_r} <= segs_low_sum;
      {h_bytes_carry_r, h_bytes_low_r} <= bytes_low_sum;
      h_marked_r <= base_marked + 32'(l_op_r.mark);
    end

    w_id_r <= h_id_r;
    w_count_r.segs[31:0] <= h_segs_low_r;
    w_count_r.bytes[31:0] <= h_bytes_low_r;
    w_count_r.marked <= h_marked_r;
    if (h_clear_r) begin
      w_count_r.segs[63:32]  <= '0;
      w_count_r.bytes[63:32] <= '0;
    end else begin
      w_count_r.segs[63:32]  <= h_segs_high_base + 32'(h_segs_carry_r);
      w_count_r.bytes[63:32] <= h_bytes_high_base + 32'(h_bytes_carry_r);
    end

    d1_id_r <= w_id_r;
    d1_count_r <= w_count_r;
    d2_count_r <= d1_count_r;
  end

  assign o_valid = w_valid_r;
  assign o_id = w_id_r;
  assign o_count = w_count_r;

  // Checks
`ifndef SYNTHESIS
  a_no_op_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_r |-> !i_op_valid);
  a_id_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op_valid |-> (int'(i_op.id) < N_CONN));
  a_clear_adds_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_op_valid && i_op.clear) |-> !(i_op.seg || i_op.mark || (i_op.bytes != '0)));
`endif

endmodule

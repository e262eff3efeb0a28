// Cuts one placement into per-buffer pieces by parallel compares on the ring
module bmj_rx_place_split
  import bmj_pkg::*;
  import bmj_rx_place_pkg::*;
#(
    parameter int N_RING = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                    i_valid,
    input place_cmd_t              i_cmd,
    input seq_t                    i_end,
    input logic                    i_match,
    input logic       [N_RING-1:0] i_live,
    input rbuf_t      [N_RING-1:0] i_buf,

    output logic                    o_valid,
    output place_cmd_t              o_cmd,
    output logic       [N_RING-1:0] o_mask,
    output piece_t     [N_RING-1:0] o_piece
);

  // Overlap of [seq, end) with each buffer
  logic p1_valid_r;
  place_cmd_t p1_cmd_r;
  logic [N_RING-1:0] p1_hit_r;
  host_addr_t [N_RING-1:0] p1_addr_r;
  seq_t [N_RING-1:0] p1_buf_off_r;
  logic [N_RING-1:0][15:0] p1_seg_off_r;
  logic [N_RING-1:0][15:0] p1_seg_end_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r <= 1'b0;
    end else begin
      p1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    p1_cmd_r <= i_cmd;
    for (int i = 0; i < N_RING; i++) begin
      logic starts_inside;
      logic ends_inside;
      seq_t buf_off;
      seq_t seg_off;
      seq_t seg_end;

      starts_inside = seq_le(i_buf[i].start, i_cmd.seq);
      ends_inside = seq_le(i_end, i_buf[i].stop);
      buf_off = i_cmd.seq - i_buf[i].start;
      seg_off = i_buf[i].start - i_cmd.seq;
      seg_end = i_buf[i].stop - i_cmd.seq;

      p1_hit_r[i] <= i_match && i_live[i] && (i_cmd.len != '0) && seq_lt(
          i_buf[i].start, i_end
      ) && seq_lt(
          i_cmd.seq, i_buf[i].stop
      );
      p1_addr_r[i] <= i_buf[i].addr;
      p1_buf_off_r[i] <= starts_inside ? buf_off : '0;
      p1_seg_off_r[i] <= starts_inside ? '0 : seg_off[15:0];
      p1_seg_end_r[i] <= ends_inside ? i_cmd.len : seg_end[15:0];
    end
  end

  // Host address, length and frame offset of each piece
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= p1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_cmd  <= p1_cmd_r;
    o_mask <= p1_hit_r;
    for (int i = 0; i < N_RING; i++) begin
      o_piece[i].addr <= p1_addr_r[i] + HOST_ADDR_W'(p1_buf_off_r[i]);
      o_piece[i].len <= p1_seg_end_r[i] - p1_seg_off_r[i];
      o_piece[i].fb_off <= p1_cmd_r.frame_off + p1_seg_off_r[i][10:0];
    end
  end

endmodule

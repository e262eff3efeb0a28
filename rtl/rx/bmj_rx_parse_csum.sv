// Streaming TCP checksum of the receive parser
//
// We sum every beat through the adder tree with the bytes outside the TCP
// segment masked, from the TCP header to the end given by the IP length, so
// Ethernet padding drops out. The segment bounds come from header bytes that
// always arrive before the first TCP byte, and the frame total is held for the
// parser to add the pseudo-header.
module bmj_rx_parse_csum
  import bmj_pkg::*;
  import bmj_rx_parse_pkg::*;
#(
    parameter int DATA_W = 256,
    parameter int BEAT_CNT_W = 7,
    localparam int BYTES = DATA_W / 8,
    localparam int LANE_W = $clog2(BYTES),
    localparam int POS_W = BEAT_CNT_W + LANE_W,
    localparam int HEAD_BYTES = 32
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [HEAD_BYTES*8-1:0] i_head,
    input logic i_beat_valid,
    input logic i_beat_first,
    input logic i_beat_last,
    input logic [BEAT_CNT_W-1:0] i_beat_idx,
    input logic [DATA_W-1:0] i_data,
    input logic [BYTES-1:0] i_keep,
    output logic [STREAM_SUM_W-1:0] o_total
);

  localparam int BOUND_W = 17;
  localparam int TREE_SUM_W = 16 + $clog2(DATA_W / 16) + 1;

  function automatic logic [7:0] head_byte(input int index);
    return i_head[8*index+:8];
  endfunction

  // Segment bounds, from the header beats seen before the current beat
  logic vlan;
  logic [15:0] eth_type;
  logic [4:0] l2_len;
  logic [3:0] ihl;
  logic [15:0] total_len;
  logic [15:0] v6_payload_len;
  logic [BOUND_W-1:0] start_nxt;
  logic [BOUND_W-1:0] end_nxt;
  logic [BOUND_W-1:0] start_r;
  logic [BOUND_W-1:0] end_r;

  always_comb begin
    vlan = ({head_byte(12), head_byte(13)} == ETYPE_VLAN);
    eth_type = vlan ? {head_byte(16), head_byte(17)} : {head_byte(12), head_byte(13)};
    l2_len = vlan ? 5'(ETH_BYTES + VLAN_BYTES) : 5'(ETH_BYTES);
    ihl = vlan ? head_byte(18) [3:0] : head_byte(14) [3:0];
    total_len = vlan ? {head_byte(20), head_byte(21)} : {head_byte(16), head_byte(17)};
    v6_payload_len = vlan ? {head_byte(22), head_byte(23)} : {head_byte(18), head_byte(19)};
    if (eth_type == ETYPE_IPV4) begin
      start_nxt = BOUND_W'(l2_len) + BOUND_W'({ihl, 2'b00});
      end_nxt   = BOUND_W'(l2_len) + BOUND_W'(total_len);
    end else if (eth_type == ETYPE_IPV6) begin
      start_nxt = BOUND_W'(l2_len) + BOUND_W'(40);
      end_nxt   = BOUND_W'(l2_len) + BOUND_W'(40) + BOUND_W'(v6_payload_len);
    end else begin
      start_nxt = '1;
      end_nxt   = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    start_r <= start_nxt;
    end_r   <= end_nxt;
  end

  // Beat masked to the segment
  logic [BYTES-1:0] seg_keep;
  logic [POS_W-1:0] pos;

  always_comb begin
    for (int lane = 0; lane < BYTES; lane++) begin
      pos = {i_beat_idx, LANE_W'(lane)};
      seg_keep[lane] = i_keep[lane] && (int'(pos) >= MIN_TCP_START) &&
          (BOUND_W'(pos) >= start_r) && (BOUND_W'(pos) < end_r);
    end
  end

  logic tree_valid;
  logic [TREE_SUM_W-1:0] tree_sum;

  bmj_csum_tree #(
      .DATA_W(DATA_W)
  ) u_tree (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_beat_valid),
      .i_data (i_data),
      .i_keep (seg_keep),
      .o_valid(tree_valid),
      .o_sum  (tree_sum)
  );

  // Frame boundaries travel beside the tree
  logic [1:0] first_pipe_r;
  logic [1:0] last_pipe_r;

  always_ff @(posedge i_clk) begin
    first_pipe_r <= {first_pipe_r[0], i_beat_first};
    last_pipe_r  <= {last_pipe_r[0], i_beat_last};
  end

  // Running sum per frame
  logic [STREAM_SUM_W-1:0] acc_nxt;
  logic [STREAM_SUM_W-1:0] acc_r;
  logic [STREAM_SUM_W-1:0] total_r;

  assign acc_nxt = (first_pipe_r[1] ? '0 : acc_r) + STREAM_SUM_W'(tree_sum);

  always_ff @(posedge i_clk) begin
    if (tree_valid) begin
      acc_r <= acc_nxt;
      if (last_pipe_r[1]) begin
        total_r <= acc_nxt;
      end
    end
  end

  assign o_total = total_r;

endmodule

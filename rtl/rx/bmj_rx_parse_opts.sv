// TCP option walk of the receive parser
//
// Option starts are found without a sequential walk. Each byte position gets a
// one-hot link to the position its option would hand over to (one byte on for
// NOP, its length on for multi-byte kinds), and a start bit ripples along these
// links from byte 0. The ripple is split over two cycles at byte 20 to keep the
// chain short, and the third cycle picks the first well-formed instance of every
// kind we decode. Which positions would be malformed or would hold a decoded
// kind is worked out beside the second cycle's ripple, so the third cycle only
// gates those flags with the start bits.
module bmj_rx_parse_opts
  import bmj_pkg::*;
  import bmj_rx_parse_pkg::*;
(
    input logic i_clk,
    input logic [TCP_HDR_BYTES*8-1:0] i_tcp_hdr,
    output tcp_opts_t o_opts,
    output logic o_malformed
);

  localparam int SPLIT = OPT_BYTES / 2;
  // Zero bytes past the option space so that every field read stays in range
  localparam int PAD_BYTES = OPT_BYTES + 40;
  localparam int LEN_W = 6;

  localparam logic [7:0] KIND_EOL = 8'd0;
  localparam logic [7:0] KIND_NOP = 8'd1;
  localparam logic [7:0] KIND_MSS = 8'd2;
  localparam logic [7:0] KIND_WS = 8'd3;
  localparam logic [7:0] KIND_SACK_OK = 8'd4;
  localparam logic [7:0] KIND_SACK = 8'd5;
  localparam logic [7:0] KIND_TS = 8'd8;

  typedef logic [PAD_BYTES*8-1:0] opt_bytes_t;
  typedef logic [OPT_BYTES-1:0] pos_t;
  typedef logic [7:0] byte_t;

  // A multi-byte kind whose length byte is missing, below 2 or past the end
  function automatic logic bad_at(input byte_t kind, input byte_t opt_len,
                                  input logic [LEN_W-1:0] len, input int pos);
    return (kind != KIND_EOL) && (kind != KIND_NOP) &&
        ((pos + 1 >= int'(len)) || (opt_len < 8'd2) || (pos + int'(opt_len) > int'(len)));
  endfunction

  // One-hot position that the option at from hands over to, if it starts there
  function automatic pos_t link_from(input byte_t kind, input byte_t opt_len,
                                     input logic [LEN_W-1:0] len, input int from);
    pos_t target;
    target = '0;
    if (kind == KIND_NOP) begin
      target = pos_t'(1) << (from + 1);
    end else if (kind != KIND_EOL && !bad_at(kind, opt_len, len, from)) begin
      target = pos_t'(1) << (from + int'(opt_len));
    end
    return target;
  endfunction

  // First cycle: option space and the ripple over the low half
  opt_bytes_t bytes_c3;
  byte_t ob_c3[PAD_BYTES];
  logic [3:0] doff;
  logic [LEN_W-1:0] len_c3;
  pos_t link_c3[SPLIT];
  pos_t start_lo;
  pos_t carry;

  always_comb begin
    bytes_c3 = {{(PAD_BYTES - OPT_BYTES) * 8{1'b0}}, i_tcp_hdr[8*20+:8*OPT_BYTES]};
    for (int b = 0; b < PAD_BYTES; b++) begin
      ob_c3[b] = bytes_c3[8*b+:8];
    end
    doff   = i_tcp_hdr[8*12+4+:4];
    len_c3 = (doff > 4'd5) ? {doff, 2'b00} - LEN_W'(20) : '0;
    for (int q = 0; q < SPLIT; q++) begin
      link_c3[q] = link_from(ob_c3[q], ob_c3[q+1], len_c3, q);
    end

    start_lo = '0;
    carry = '0;
    for (int p = 0; p < SPLIT; p++) begin
      start_lo[p] = ((p == 0) || carry[p]) && (p < int'(len_c3));
      if (start_lo[p]) begin
        carry = carry | link_c3[p];
      end
    end
  end

  opt_bytes_t bytes_c4;
  byte_t ob_c4[PAD_BYTES];
  logic [LEN_W-1:0] len_c4;
  pos_t start_lo_c4;
  pos_t carry_c4;

  always_ff @(posedge i_clk) begin
    bytes_c4 <= bytes_c3;
    len_c4 <= len_c3;
    start_lo_c4 <= start_lo;
    carry_c4 <= carry;
  end

  // Second cycle: the ripple over the high half
  pos_t link_c4[OPT_BYTES];
  pos_t start;
  pos_t reach;

  always_comb begin
    for (int b = 0; b < PAD_BYTES; b++) begin
      ob_c4[b] = bytes_c4[8*b+:8];
    end
    for (int q = 0; q < OPT_BYTES; q++) begin
      link_c4[q] = (q >= SPLIT) ? link_from(ob_c4[q], ob_c4[q+1], len_c4, q) : '0;
    end
    start = start_lo_c4;
    reach = carry_c4;
    for (int p = SPLIT; p < OPT_BYTES; p++) begin
      start[p] = reach[p] && (p < int'(len_c4));
      if (start[p]) begin
        reach = reach | link_c4[p];
      end
    end
  end

  // Position flags for the third cycle, ahead of the start bits
  pos_t bad_at_c4;
  pos_t mss_at_c4;
  pos_t ws_at_c4;
  pos_t sack_ok_at_c4;
  pos_t ts_at_c4;
  pos_t sack_at_c4;

  always_comb begin
    for (int p = 0; p < OPT_BYTES; p++) begin
      bad_at_c4[p] = bad_at(ob_c4[p], ob_c4[p+1], len_c4, p);
      mss_at_c4[p] = (ob_c4[p] == KIND_MSS) && (ob_c4[p+1] == 8'd4);
      ws_at_c4[p] = (ob_c4[p] == KIND_WS) && (ob_c4[p+1] == 8'd3);
      sack_ok_at_c4[p] = (ob_c4[p] == KIND_SACK_OK) && (ob_c4[p+1] == 8'd2);
      ts_at_c4[p] = (ob_c4[p] == KIND_TS) && (ob_c4[p+1] == 8'd10);
      sack_at_c4[p] = (ob_c4[p] == KIND_SACK) &&
          ((ob_c4[p+1] == 8'd10) || (ob_c4[p+1] == 8'd18) || (ob_c4[p+1] == 8'd26) ||
           (ob_c4[p+1] == 8'd34));
    end
  end

  opt_bytes_t bytes_c5;
  byte_t ob[PAD_BYTES];
  pos_t start_c5;
  pos_t bad_at_c5;
  pos_t mss_at_c5;
  pos_t ws_at_c5;
  pos_t sack_ok_at_c5;
  pos_t ts_at_c5;
  pos_t sack_at_c5;

  always_ff @(posedge i_clk) begin
    bytes_c5 <= bytes_c4;
    start_c5 <= start;
    bad_at_c5 <= bad_at_c4;
    mss_at_c5 <= mss_at_c4;
    ws_at_c5 <= ws_at_c4;
    sack_ok_at_c5 <= sack_ok_at_c4;
    ts_at_c5 <= ts_at_c4;
    sack_at_c5 <= sack_at_c4;
  end

  // Third cycle: first well-formed instance of each kind
  pos_t  bad;
  pos_t  is_mss;
  pos_t  is_ws;
  pos_t  is_sack_ok;
  pos_t  is_ts;
  pos_t  is_sack;
  pos_t  first_mss;
  pos_t  first_ws;
  pos_t  first_ts;
  pos_t  first_sack;
  byte_t ws_raw;
  byte_t sack_len;

  function automatic pos_t first_of(input pos_t hits);
    pos_t first;
    logic found;
    found = 1'b0;
    for (int p = 0; p < OPT_BYTES; p++) begin
      first[p] = hits[p] && !found;
      found = found || hits[p];
    end
    return first;
  endfunction

  always_comb begin
    for (int b = 0; b < PAD_BYTES; b++) begin
      ob[b] = bytes_c5[8*b+:8];
    end
    for (int p = 0; p < OPT_BYTES; p++) begin
      bad[p] = start_c5[p] && bad_at_c5[p];
      is_mss[p] = start_c5[p] && !bad_at_c5[p] && mss_at_c5[p];
      is_ws[p] = start_c5[p] && !bad_at_c5[p] && ws_at_c5[p];
      is_sack_ok[p] = start_c5[p] && !bad_at_c5[p] && sack_ok_at_c5[p];
      is_ts[p] = start_c5[p] && !bad_at_c5[p] && ts_at_c5[p];
      is_sack[p] = start_c5[p] && !bad_at_c5[p] && sack_at_c5[p];
    end
    first_mss = first_of(is_mss);
    first_ws = first_of(is_ws);
    first_ts = first_of(is_ts);
    first_sack = first_of(is_sack);

    o_malformed = |bad;
    o_opts = '0;
    o_opts.mss_present = |is_mss;
    o_opts.ws_present = |is_ws;
    o_opts.sack_ok = |is_sack_ok;
    o_opts.ts_present = |is_ts;
    ws_raw = '0;
    sack_len = '0;
    for (int p = 0; p < OPT_BYTES; p++) begin
      if (first_mss[p]) begin
        o_opts.mss = o_opts.mss | {ob[p+2], ob[p+3]};
      end
      if (first_ws[p]) begin
        ws_raw = ws_raw | ob[p+2];
      end
      if (first_ts[p]) begin
        o_opts.tsval = o_opts.tsval | {ob[p+2], ob[p+3], ob[p+4], ob[p+5]};
        o_opts.tsecr = o_opts.tsecr | {ob[p+6], ob[p+7], ob[p+8], ob[p+9]};
      end
      if (first_sack[p]) begin
        sack_len = sack_len | ob[p+1];
        for (int b = 0; b < SACK_BLOCKS; b++) begin
          o_opts.sack[b].left = o_opts.sack[b].left |
              {ob[p+2+8*b], ob[p+3+8*b], ob[p+4+8*b], ob[p+5+8*b]};
          o_opts.sack[b].right = o_opts.sack[b].right |
              {ob[p+6+8*b], ob[p+7+8*b], ob[p+8+8*b], ob[p+9+8*b]};
        end
      end
    end

    // Shift counts above 14 are used as 14 (RFC 7323 section 2.3)
    o_opts.ws = (ws_raw > 8'd14) ? 4'd14 : ws_raw[3:0];

    // Lengths 10, 18, 26 and 34 carry one to four blocks
    o_opts.sack_count = sack_len[5:3];
    for (int b = 0; b < SACK_BLOCKS; b++) begin
      if (b >= int'(sack_len[5:3])) begin
        o_opts.sack[b] = '0;
      end
    end
  end

endmodule

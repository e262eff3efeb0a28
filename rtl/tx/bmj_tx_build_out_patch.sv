// Header patch of the transmit mux
//
// A segment, and a required reply from the lane, takes its connection's
// newest ACK state at its pick. We sum the RFC 1624 updates of the words that
// change in two registered halves, fold them into the TCP checksum a cycle
// later, and the mux loads the patched header in its patch state. A frame
// whose new ACK number reaches the left edge of one of its SACK blocks leaves
// with its whole SACK option written as NOPs, so that no block at or below
// the ACK number reaches the peer as a D-SACK (RFC 2883). Lane frames
// that keep their own ACK fields only move their sequence number, window and
// TSval, with a checksum taken from the lane's header sum.
module bmj_tx_build_out_patch
  import bmj_pkg::*;
  import bmj_tx_build_pkg::*;
(
    input logic i_clk,

    input slot_info_t i_info,
    input logic [HDR_BYTES*8-1:0] i_hdr,
    output logic [HDR_BYTES*8-1:0] o_hdr_patched,

    input logic i_lane_pick,
    input slot_info_t i_pick,
    output logic [HDR_BYTES*8-1:0] o_hdr_lane_moved
);

  localparam int PATCH_TERMS = 16;
  localparam logic [7:0] OPT_NOP = 8'd1;

  // Checksum with the ACK patch as an RFC 1624 update of the words it
  // changes. The flags word differs only in its low byte.
  logic [PATCH_TERMS-1:0][15:0] terms;
  logic [19:0] part_a_r;
  logic [19:0] part_b_r;
  logic [15:0] csum_r;
  logic [20:0] total;
  logic [16:0] total_once;
  logic [15:0] total_fold;

  always_comb begin
    terms = '0;
    terms[0] = i_info.hdr_sum;
    terms[1] = i_info.pay_sum;
    if (i_info.patch) begin
      terms[2] = ~i_info.ack[31:16];
      terms[3] = ~i_info.ack[15:0];
      terms[4] = ~i_info.wnd;
      terms[5] = ~{8'd0, i_info.flags};
      terms[6] = i_info.fresh.ack[31:16];
      terms[7] = i_info.fresh.ack[15:0];
      terms[8] = i_info.fresh.wnd;
      terms[9] = {8'd0, i_info.flags[7], i_info.fresh.ece, i_info.flags[5:0]};
      if (i_info.ts_present) begin
        terms[10] = csum_add(~i_info.tsecr[31:16], i_info.fresh.tsecr[31:16]);
        terms[11] = csum_add(~i_info.tsecr[15:0], i_info.fresh.tsecr[15:0]);
      end
    end
    if (i_info.move_seq) begin
      terms[12] = csum_add(~i_info.seq[31:16], i_info.seq_now[31:16]);
      terms[13] = csum_add(~i_info.seq[15:0], i_info.seq_now[15:0]);
    end
    if (i_info.move_tsval) begin
      terms[14] = csum_add(~i_info.tsval[31:16], i_info.tsval_now[31:16]);
      terms[15] = csum_add(~i_info.tsval[15:0], i_info.tsval_now[15:0]);
    end
  end

  // SACK option of the frame as laid out, judged against the new ACK number
  // in the cycle the halves are summed
  logic [2:0] sack_laid;
  logic strip_r;
  logic [15:0] strip_term;
  int sack_start;
  int sack_end;

  always_comb begin
    sack_laid = i_info.sack_count;
    if (i_info.ts_present && sack_laid > 3'd3) begin
      sack_laid = 3'd3;
    end
    if (sack_laid > 3'(SACK_BLOCKS)) begin
      sack_laid = 3'(SACK_BLOCKS);
    end
  end

  always_ff @(posedge i_clk) begin
    strip_r <= i_info.patch && sack_laid != '0 && seq_le(i_info.sack_low, i_info.fresh.ack);
  end

  assign strip_term = strip_r ? i_info.sack_strip : '0;
  assign sack_start = int'(i_info.tcp_off) + 20 + (i_info.ts_present ? 12 : 0);
  assign sack_end = sack_start + 4 + 8 * int'(sack_laid);
  assign total = 21'(part_a_r) + 21'(part_b_r) + 21'(strip_term);
  assign total_once = {1'b0, total[15:0]} + 17'(total[20:16]);
  assign total_fold = total_once[15:0] + {15'd0, total_once[16]};

  always_ff @(posedge i_clk) begin
    part_a_r <= 20'(terms[0]) + 20'(terms[1]) + 20'(terms[2]) + 20'(terms[3]) + 20'(terms[4]) +
        20'(terms[5]) + 20'(terms[12]) + 20'(terms[14]);
    part_b_r <= 20'(terms[6]) + 20'(terms[7]) + 20'(terms[8]) + 20'(terms[9]) + 20'(terms[10]) +
        20'(terms[11]) + 20'(terms[13]) + 20'(terms[15]);
    csum_r <= ~total_fold;
  end

  // Header patch at the template's offsets
  int tcp_off;

  assign tcp_off = int'(i_info.tcp_off);

  always_comb begin
    o_hdr_patched = i_hdr;
    for (int b = 0; b < HDR_BYTES - 4; b++) begin
      if (b == tcp_off) begin
        if (i_info.patch) begin
          for (int k = 0; k < 4; k++) begin
            o_hdr_patched[8*(b+8+k)+:8] = i_info.fresh.ack[8*(3-k)+:8];
          end
          o_hdr_patched[8*(b+13)+6]  = i_info.fresh.ece;
          o_hdr_patched[8*(b+14)+:8] = i_info.fresh.wnd[15:8];
          o_hdr_patched[8*(b+15)+:8] = i_info.fresh.wnd[7:0];
        end
        if (i_info.move_seq) begin
          for (int k = 0; k < 4; k++) begin
            o_hdr_patched[8*(b+4+k)+:8] = i_info.seq_now[8*(3-k)+:8];
          end
        end
        o_hdr_patched[8*(b+16)+:8] = csum_r[15:8];
        o_hdr_patched[8*(b+17)+:8] = csum_r[7:0];
      end
      if (b == tcp_off + 24 && i_info.move_tsval) begin
        for (int k = 0; k < 4; k++) begin
          o_hdr_patched[8*(b+k)+:8] = i_info.tsval_now[8*(3-k)+:8];
        end
      end
      if (b == tcp_off + 28 && i_info.patch && i_info.ts_present) begin
        for (int k = 0; k < 4; k++) begin
          o_hdr_patched[8*(b+k)+:8] = i_info.fresh.tsecr[8*(3-k)+:8];
        end
      end
    end
    for (int b = 0; b < HDR_BYTES; b++) begin
      if (strip_r && b >= sack_start && b < sack_end) begin
        o_hdr_patched[8*b+:8] = OPT_NOP;
      end
    end
  end

  // Lane frames that keep their own ACK fields skip the patch states, so the
  // mux moves their sequence number and TSval while beat 0 leaves. The
  // checksum is taken from the lane's header sum, not from the header, so a
  // stalled beat 0 rewrites the same value.
  logic [4:0][15:0] lane_diff_r;
  logic [15:0] lane_sum_r;
  logic [18:0] lane_part_r;
  logic [16:0] lane_once;
  logic [15:0] lane_csum;

  always_ff @(posedge i_clk) begin
    if (i_lane_pick) begin
      lane_diff_r <= '0;
      lane_sum_r  <= i_pick.hdr_sum;
      if (i_pick.move_seq) begin
        lane_diff_r[0] <= csum_add(~i_pick.seq[31:16], i_pick.seq_now[31:16]);
        lane_diff_r[1] <= csum_add(~i_pick.seq[15:0], i_pick.seq_now[15:0]);
      end
      if (i_pick.move_tsval) begin
        lane_diff_r[2] <= csum_add(~i_pick.tsval[31:16], i_pick.tsval_now[31:16]);
        lane_diff_r[3] <= csum_add(~i_pick.tsval[15:0], i_pick.tsval_now[15:0]);
      end
      if (i_pick.move_wnd) begin
        lane_diff_r[4] <= csum_add(~i_pick.wnd, i_pick.wnd_now);
      end
    end
    lane_part_r <= 19'(lane_sum_r) + 19'(lane_diff_r[0]) + 19'(lane_diff_r[1]) +
        19'(lane_diff_r[2]) + 19'(lane_diff_r[3]) + 19'(lane_diff_r[4]);
  end

  assign lane_once = {1'b0, lane_part_r[15:0]} + 17'(lane_part_r[18:16]);
  assign lane_csum = ~(lane_once[15:0] + {15'd0, lane_once[16]});

  always_comb begin
    o_hdr_lane_moved = i_hdr;
    for (int b = 0; b < HDR_BYTES - 4; b++) begin
      if (b == tcp_off) begin
        if (i_info.move_seq) begin
          for (int k = 0; k < 4; k++) begin
            o_hdr_lane_moved[8*(b+4+k)+:8] = i_info.seq_now[8*(3-k)+:8];
          end
        end
        if (i_info.move_wnd) begin
          o_hdr_lane_moved[8*(b+14)+:8] = i_info.wnd_now[15:8];
          o_hdr_lane_moved[8*(b+15)+:8] = i_info.wnd_now[7:0];
        end
        o_hdr_lane_moved[8*(b+16)+:8] = lane_csum[15:8];
        o_hdr_lane_moved[8*(b+17)+:8] = lane_csum[7:0];
      end
      if (b == tcp_off + 24 && i_info.move_tsval) begin
        for (int k = 0; k < 4; k++) begin
          o_hdr_lane_moved[8*(b+k)+:8] = i_info.tsval_now[8*(3-k)+:8];
        end
      end
    end
  end

endmodule

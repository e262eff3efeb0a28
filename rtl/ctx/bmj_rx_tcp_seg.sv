// Receive sequence space: acceptance, PAWS, trimming and the out-of-order list
//
// We test a segment against RCV.NXT and the advertised edge, trim it to the
// posted space, and either take it in order (closing any held range it reaches)
// or hold it as an out-of-order range. The list keeps up to four disjoint,
// non-adjacent ranges with the most recently updated one first, which is the
// order of the SACK option. Every range compare is made against the
// segment's own end rather than the trimmed end, which keeps them parallel.
module bmj_rx_tcp_seg
  import bmj_pkg::*;
  import bmj_ctx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input rx_seg_t i_seg,
    input rx_pre_t i_pre,
    input rxs_t i_rxs,
    input logic i_ts_ok,
    output seq_t o_data_end,
    output logic o_seq_in_wnd,
    output logic o_acceptable,
    output logic o_zero_wnd_ack_ok,
    output logic o_paws_fail,
    output logic o_ts_update,
    output logic o_in_order,
    output logic o_ooo_take,
    output logic o_ooo_drop,
    output logic o_hole_filled,
    output seq_t o_place_seq,
    output logic [15:0] o_place_len,
    output logic [10:0] o_frame_off,
    output seq_t o_rcv_nxt,
    output logic o_fin_fits,
    output logic [OOO_RANGES-1:0] o_ooo_valid,
    output seq_range_t [OOO_RANGES-1:0] o_ooo
);

  // Picks with masks, because synthesis folds a mux of two compares or sums
  // with a shared operand into one behind the select
  function automatic logic pick_bit(input logic first, input logic a, input logic b);
    return (first && a) || (!first && b);
  endfunction

  function automatic seq_t pick_seq(input logic first, input seq_t a, input seq_t b);
    return ({32{first}} & a) | ({32{!first}} & b);
  endfunction

  // Segment arithmetic
  seq_t seg_len;
  logic wnd_zero;
  logic last_in_wnd;

  assign seg_len = i_pre.seg_len;
  assign o_data_end = i_pre.data_end;
  assign wnd_zero = i_pre.wnd_zero;
  assign o_seq_in_wnd = i_pre.seq_in_wnd;
  assign last_in_wnd = i_pre.last_in_wnd;

  // Acceptance test of RFC 9293 section 3.10.7.4, with the older edge of a
  // window field rounded down taken as the right edge. bmj_ctx forms the
  // window compares in F. A zero-length segment at the edge itself is taken as
  // well, as Linux does, because a peer that has filled the window over a
  // hole sends its ACKs there.
  always_comb begin
    if (seg_len == '0) begin
      o_acceptable = (i_seg.seq == i_rxs.rcv_nxt) || (!wnd_zero && o_seq_in_wnd) ||
          i_pre.edge_ack_ok;
    end else begin
      o_acceptable = !wnd_zero && (o_seq_in_wnd || last_in_wnd || i_pre.edge_data_ok);
    end
  end

  // A closed window still takes the ACK of a segment at RCV.NXT
  assign o_zero_wnd_ack_ok = wnd_zero && i_seg.seq == i_rxs.rcv_nxt;

  // PAWS and TS.Recent (RFC 7323 sections 4.3 and 5.3)
  assign o_paws_fail = i_ts_ok && i_seg.opts.ts_present && !i_seg.flags.rst && i_pre.tsval_old;
  assign o_ts_update = i_ts_ok && i_seg.opts.ts_present && !i_pre.tsval_old && i_pre.seq_to_acked;

  // Placement bounds
  seq_t place_end;
  seq_t trim_front;
  logic has_data;
  logic ooo_candidate;

  // The placement end is the smaller of the data end and the posted edge.
  // Every compare and difference with it is formed against both candidates
  // and picked, so none of them waits for the pick.
  logic end_below_posted;
  logic nxt_below_end;
  seq_t len_from_nxt;
  seq_t len_from_seq;

  assign end_below_posted = i_pre.end_below_posted;
  assign place_end = end_below_posted ? o_data_end : i_rxs.posted_edge;
  assign len_from_seq = pick_seq(
      end_below_posted, o_data_end - i_seg.seq, i_rxs.posted_edge - i_seg.seq
  );
  assign len_from_nxt = pick_seq(
      end_below_posted, o_data_end - i_rxs.rcv_nxt, i_rxs.posted_edge - i_rxs.rcv_nxt
  );
  assign trim_front = i_rxs.rcv_nxt - i_seg.seq;
  assign has_data = i_seg.payload_len != '0;
  assign nxt_below_end = i_pre.nxt_below_end;
  assign o_in_order = i_pre.seq_to_nxt && nxt_below_end;
  assign ooo_candidate = has_data && seq_lt(
      i_rxs.rcv_nxt, i_seg.seq
  ) && seq_lt(
      i_seg.seq, i_rxs.posted_edge
  );

  // Held ranges against the segment
  logic [OOO_RANGES-1:0] reaches;
  logic [OOO_RANGES-1:0] beyond_end;
  logic [OOO_RANGES-1:0] touches;
  logic [OOO_RANGES-1:0] covers_start;

  always_comb begin
    for (int i = 0; i < OOO_RANGES; i++) begin
      reaches[i] = i_rxs.ooo_valid[i] && seq_le(i_rxs.ooo[i].left, o_data_end);
      beyond_end[i] = seq_lt(o_data_end, i_rxs.ooo[i].right);
      touches[i] = reaches[i] && seq_le(i_seg.seq, i_rxs.ooo[i].right);
      covers_start[i] = seq_lt(i_rxs.ooo[i].left, i_seg.seq);
    end
  end

  // An in-order segment is placed whole, so held bytes it overlaps are written
  // again with the same data before any completion covers them. An
  // out-of-order segment places only its bytes outside the one held range it
  // overlaps, and is not taken when that would leave two pieces or it
  // overlaps two ranges.
  logic [OOO_RANGES-1:0] left_below_data;
  logic [OOO_RANGES-1:0] left_below_posted;
  logic [OOO_RANGES-1:0] left_below_end;
  logic [OOO_RANGES-1:0] data_within;
  logic [OOO_RANGES-1:0] posted_within;
  logic [OOO_RANGES-1:0] end_within;
  logic [OOO_RANGES-1:0] overlaps;
  logic [OOO_RANGES-1:0] covers;
  logic [OOO_RANGES-1:0] starts_in;
  logic [OOO_RANGES-1:0] lowest;
  logic held_overlap;
  logic held_inside;
  logic single_overlap;
  logic new_tail;
  logic new_head;
  seq_range_t lowest_range;

  always_comb begin
    for (int i = 0; i < OOO_RANGES; i++) begin
      left_below_data[i] = seq_lt(i_rxs.ooo[i].left, o_data_end);
      left_below_posted[i] = seq_lt(i_rxs.ooo[i].left, i_rxs.posted_edge);
      left_below_end[i] = pick_bit(end_below_posted, left_below_data[i], left_below_posted[i]);
      data_within[i] = seq_le(o_data_end, i_rxs.ooo[i].right);
      posted_within[i] = seq_le(i_rxs.posted_edge, i_rxs.ooo[i].right);
      end_within[i] = pick_bit(end_below_posted, data_within[i], posted_within[i]);
      overlaps[i] = i_rxs.ooo_valid[i] && left_below_end[i] &&
          seq_lt(i_seg.seq, i_rxs.ooo[i].right);
      covers[i] = i_rxs.ooo_valid[i] && seq_le(i_rxs.ooo[i].left, i_seg.seq) && end_within[i];
      starts_in[i] = i_rxs.ooo_valid[i] && seq_le(i_rxs.ooo[i].left, i_seg.seq) &&
          seq_lt(i_seg.seq, i_rxs.ooo[i].right);
    end
    for (int i = 0; i < OOO_RANGES; i++) begin
      lowest[i] = overlaps[i];
      for (int j = 0; j < OOO_RANGES; j++) begin
        if (j != i && overlaps[j] && !seq_lt(i_rxs.ooo[i].left, i_rxs.ooo[j].left)) begin
          lowest[i] = 1'b0;
        end
      end
    end
    lowest_range = i_rxs.ooo[0];
    for (int i = 0; i < OOO_RANGES; i++) begin
      if (lowest[i]) begin
        lowest_range = i_rxs.ooo[i];
      end
    end
  end

  // Pieces beside each held range, formed before the lowest one is known
  logic [OOO_RANGES-1:0][15:0] tail_len;
  logic [OOO_RANGES-1:0][10:0] tail_off;
  logic [OOO_RANGES-1:0][15:0] head_len;
  logic [15:0] lowest_tail_len;
  logic [10:0] lowest_tail_off;
  logic [15:0] lowest_head_len;

  always_comb begin
    lowest_tail_len = '0;
    lowest_tail_off = '0;
    lowest_head_len = '0;
    for (int i = 0; i < OOO_RANGES; i++) begin
      tail_len[i] = 16'(pick_seq(end_below_posted, o_data_end - i_rxs.ooo[i].right,
                                 i_rxs.posted_edge - i_rxs.ooo[i].right));
      tail_off[i] = i_seg.payload_off + 11'(i_rxs.ooo[i].right - i_seg.seq);
      head_len[i] = 16'(i_rxs.ooo[i].left - i_seg.seq);
      lowest_tail_len = lowest_tail_len | (tail_len[i] & {16{lowest[i]}});
      lowest_tail_off = lowest_tail_off | (tail_off[i] & {11{lowest[i]}});
      lowest_head_len = lowest_head_len | (head_len[i] & {16{lowest[i]}});
    end
  end

  assign held_overlap = overlaps != '0;
  assign held_inside = covers != '0;
  assign single_overlap = held_overlap && ((overlaps & (overlaps - 1'b1)) == '0);
  assign new_tail = single_overlap && !held_inside && ((overlaps & starts_in) != '0);
  assign new_head = single_overlap && ((overlaps & starts_in) == '0) &&
      ((lowest & end_within) != '0);

  // In-order data: RCV.NXT jumps over a range the segment reaches
  logic jump;
  seq_t jump_to;

  always_comb begin
    jump = 1'b0;
    jump_to = place_end;
    for (int i = 0; i < OOO_RANGES; i++) begin
      if (reaches[i] && beyond_end[i]) begin
        jump = 1'b1;
        jump_to = i_rxs.ooo[i].right;
      end
    end
  end

  // Out-of-order data: merge with every range it touches
  seq_range_t merged;
  logic no_room;

  always_comb begin
    merged.left  = i_seg.seq;
    merged.right = place_end;
    for (int i = 0; i < OOO_RANGES; i++) begin
      if (touches[i] && covers_start[i]) begin
        merged.left = i_rxs.ooo[i].left;
      end
      if (touches[i] && beyond_end[i]) begin
        merged.right = i_rxs.ooo[i].right;
      end
    end
  end

  assign no_room = &i_rxs.ooo_valid && touches == '0;
  assign o_ooo_take = ooo_candidate && !no_room &&
      (!held_overlap || held_inside || new_tail || new_head);
  assign o_ooo_drop = ooo_candidate && no_room;
  assign o_hole_filled = o_in_order && i_rxs.ooo_valid != '0;

  // New list, most recent first, valid entries packed low
  always_comb begin
    int unsigned count;
    logic [OOO_RANGES-1:0] keep;
    o_ooo_valid = '0;
    o_ooo = i_rxs.ooo;
    count = 0;
    keep = i_rxs.ooo_valid;
    if (o_in_order) begin
      keep = i_rxs.ooo_valid & ~reaches;
    end else if (o_ooo_take) begin
      keep = i_rxs.ooo_valid & ~touches;
      o_ooo_valid[0] = 1'b1;
      o_ooo[0] = merged;
      count = 1;
    end
    for (int i = 0; i < OOO_RANGES; i++) begin
      if (keep[i] && count < OOO_RANGES) begin
        o_ooo_valid[count] = 1'b1;
        o_ooo[count] = i_rxs.ooo[i];
        count = count + 1;
      end
    end
  end

  // Placement command and the new RCV.NXT
  always_comb begin
    o_place_seq = i_rxs.rcv_nxt;
    o_place_len = '0;
    o_frame_off = i_seg.payload_off;
    o_rcv_nxt   = i_rxs.rcv_nxt;
    if (o_in_order) begin
      o_place_len = 16'(len_from_nxt);
      o_frame_off = i_seg.payload_off + trim_front[10:0];
      o_rcv_nxt   = jump ? jump_to : place_end;
    end else if (o_ooo_take && new_tail) begin
      o_place_seq = lowest_range.right;
      o_place_len = lowest_tail_len;
      o_frame_off = lowest_tail_off;
    end else if (o_ooo_take && new_head) begin
      o_place_seq = i_seg.seq;
      o_place_len = lowest_head_len;
    end else if (o_ooo_take && !held_inside) begin
      o_place_seq = i_seg.seq;
      o_place_len = 16'(len_from_seq);
    end
  end

  // A FIN is taken only in order, inside the posted space, and with nothing held past it
  assign o_fin_fits = seq_le(
      i_seg.seq, i_rxs.rcv_nxt
  ) && seq_le(
      i_rxs.rcv_nxt, o_data_end
  ) && seq_le(
      o_data_end, i_rxs.posted_edge
  ) && !jump;

`ifndef SYNTHESIS
  a_list_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_ooo_valid + 1'b1));

  a_placed_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ooo_take && single_overlap && (o_place_len != '0) |->
      (seq_le(o_place_seq + {16'd0, o_place_len}, lowest_range.left) ||
      seq_le(lowest_range.right, o_place_seq)));

  a_fifth_range_only_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ooo_drop |-> &i_rxs.ooo_valid);
`endif

endmodule

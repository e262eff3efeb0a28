// ACK field processing and the send-side SACK scoreboard
//
// We compare the segment's ACK and window with SND.UNA, SND.NXT and the
// window-update sequence, and build the scoreboard the ACK leaves behind. The
// peer's blocks come first, in the order it sent them, followed by the ranges
// we held that none of them touches. Ranges at or below the new SND.UNA and
// blocks outside (SND.UNA, SND.NXT] are left out, so the result stays
// disjoint and every range lies in flight.
module bmj_rx_tcp_ack
  import bmj_pkg::*;
  import bmj_ctx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input rx_seg_t i_seg,
    input rx_pre_t i_pre,
    input rxs_t i_rxs,
    input txs_t i_txs,
    input logic [3:0] i_snd_ws,
    input logic i_sack_ok,
    output logic [31:0] o_acked,
    output logic o_ack_beyond,
    output logic o_ack_new,
    output logic o_ack_all,
    output logic [31:0] o_wnd_scaled,
    output logic o_wnd_update_ok,
    output logic o_dup_candidate,
    output logic o_fin_acked,
    output logic o_recover_reached,
    output logic [SACK_BLOCKS-1:0] o_sacked_valid,
    output seq_range_t [SACK_BLOCKS-1:0] o_sacked,
    output logic [SACK_BLOCKS-1:0] o_block_kept,
    output logic [SACK_BLOCKS-1:0] o_held_kept
);

  seq_t snd_una;
  seq_t snd_nxt;

  assign snd_una = i_rxs.snd_una;
  assign snd_nxt = i_txs.snd_nxt;
  assign o_acked = i_seg.ack - snd_una;
  assign o_ack_beyond = i_pre.ack_beyond;
  assign o_ack_new = i_pre.ack_new;
  assign o_ack_all = i_seg.ack == snd_nxt;
  assign o_wnd_scaled = {16'd0, i_seg.wnd} << i_snd_ws;

  // Window update rule of RFC 9293 section 3.10.7.4, formed in F
  assign o_wnd_update_ok = i_pre.wnd_update_ok;

  assign o_dup_candidate = i_seg.ack == snd_una && i_seg.payload_len == '0 && !i_seg.flags.fin &&
      i_pre.wnd_same && snd_una != snd_nxt;
  assign o_fin_acked = i_pre.fin_acked;
  assign o_recover_reached = i_pre.recover_reached;

  // Blocks of this ACK and the ranges already held
  logic [SACK_BLOCKS-1:0] block_ok;
  logic [SACK_BLOCKS-1:0] held_ok;

  // A block inside a later one of the same ACK is a D-SACK (RFC 2883) and is
  // dropped, so no byte is counted twice
  logic [SACK_BLOCKS-1:0] block_present;
  logic [SACK_BLOCKS-1:0] block_dsack;

  always_comb begin
    for (int k = 0; k < SACK_BLOCKS; k++) begin
      block_present[k] = i_sack_ok && i_pre.block_ordered[k];
    end
    for (int k = 0; k < SACK_BLOCKS; k++) begin
      block_dsack[k] = 1'b0;
      for (int m = k + 1; m < SACK_BLOCKS; m++) begin
        if (block_present[m] && i_pre.block_overlap[k][m]) begin
          block_dsack[k] = 1'b1;
        end
      end
    end
  end

  // An edge above the new SND.UNA, compared with both candidates at once
  function automatic logic above_una(input logic ack_new, input seq_t ack, input seq_t una,
                                     input seq_t right);
    return (ack_new && seq_lt(ack, right)) || (!ack_new && seq_lt(una, right));
  endfunction

  always_comb begin
    for (int k = 0; k < SACK_BLOCKS; k++) begin
      block_ok[k] = block_present[k] && !block_dsack[k] &&
          above_una(o_ack_new, i_seg.ack, snd_una, i_seg.opts.sack[k].right) &&
          seq_le(i_seg.opts.sack[k].right, snd_nxt);
    end
    for (int j = 0; j < SACK_BLOCKS; j++) begin
      held_ok[j] = i_sack_ok && i_rxs.sacked_valid[j] &&
          above_una(o_ack_new, i_seg.ack, snd_una, i_rxs.sacked[j].right);
      for (int k = 0; k < SACK_BLOCKS; k++) begin
        if (block_ok[k] && seq_le(
                i_seg.opts.sack[k].left, i_rxs.sacked[j].right
            ) && seq_le(
                i_rxs.sacked[j].left, i_seg.opts.sack[k].right
            )) begin
          held_ok[j] = 1'b0;
        end
      end
    end
  end

  assign o_block_kept = block_ok;

  // Packed scoreboard: new blocks first, then the held ranges in their order
  always_comb begin
    int unsigned count;
    o_sacked_valid = '0;
    o_sacked = i_rxs.sacked;
    o_held_kept = '0;
    count = 0;
    for (int k = 0; k < SACK_BLOCKS; k++) begin
      if (block_ok[k]) begin
        o_sacked_valid[count] = 1'b1;
        o_sacked[count] = i_seg.opts.sack[k];
        count = count + 1;
      end
    end
    for (int j = 0; j < SACK_BLOCKS; j++) begin
      if (held_ok[j] && count < SACK_BLOCKS) begin
        o_held_kept[j] = 1'b1;
        o_sacked_valid[count] = 1'b1;
        o_sacked[count] = i_rxs.sacked[j];
        count = count + 1;
      end
    end
  end

`ifndef SYNTHESIS
  a_scoreboard_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_sacked_valid + 1'b1));
`endif

endmodule

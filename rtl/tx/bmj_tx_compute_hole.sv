// Retransmission hole of the transmit compute (X1)
//
// We bound the next hole at or above the frontier from the SACK scoreboard as
// the banks were read. The hole starts past a SACKed range that holds the
// frontier and ends at the next SACKed range, and a NewReno recovery resends
// one segment at SND.UNA. A SACK recovery takes the hole of bmj_tx_compute_sack.
// Every range is placed against both frontier candidates at once, and the
// candidate is picked after, so no compare waits for another.
module bmj_tx_compute_hole
  import bmj_pkg::*;
  import bmj_ctx_pkg::*;
(
    input rxs_t i_x_rxs,
    input seq_t i_stored,
    input logic i_reset_frontier,
    input logic i_sack_mode,
    input logic i_sack_recovery,
    input logic i_newreno_recovery,
    input seq_t i_sack_start,
    input seq_t i_sack_end,
    input seq_t i_snd_una,
    input logic [31:0] i_smss,
    output seq_t o_rtx_start,
    output seq_t o_rtx_end
);

  function automatic seq_t seq_min(input seq_t a, input seq_t b);
    return seq_lt(a, b) ? a : b;
  endfunction

  // Scoreboard ranges against both frontier candidates
  logic [SACK_BLOCKS-1:0] holds_frontier;
  logic [SACK_BLOCKS-1:0] above_frontier;
  logic [SACK_BLOCKS-1:0] nearest;
  logic [SACK_BLOCKS-1:0] highest;
  logic [SACK_BLOCKS-1:0] start_pick;

  always_comb begin
    for (int i = 0; i < SACK_BLOCKS; i++) begin
      seq_range_t range;
      logic holds_una;
      logic holds_stored;
      logic above_una;
      logic above_stored;
      range = i_x_rxs.sacked[i];

      holds_una = seq_le(range.left, i_snd_una) && seq_lt(i_snd_una, range.right);
      holds_stored = seq_le(range.left, i_stored) && seq_lt(i_stored, range.right);
      above_una = seq_lt(i_snd_una, range.left);
      above_stored = seq_lt(i_stored, range.left);
      holds_frontier[i] = i_x_rxs.sacked_valid[i] &&
          (i_reset_frontier ? holds_una : holds_stored);
      above_frontier[i] = i_x_rxs.sacked_valid[i] &&
          (i_reset_frontier ? above_una : above_stored);
    end

    // The pairwise orders leave at most one nearest and one highest range,
    // whatever the ranges hold
    for (int i = 0; i < SACK_BLOCKS; i++) begin
      nearest[i] = above_frontier[i];
      highest[i] = i_x_rxs.sacked_valid[i];
      for (int j = 0; j < SACK_BLOCKS; j++) begin
        if (j < i) begin
          if (above_frontier[j] && seq_le(i_x_rxs.sacked[j].left, i_x_rxs.sacked[i].left)) begin
            nearest[i] = 1'b0;
          end
          if (i_x_rxs.sacked_valid[j] && seq_le(
                  i_x_rxs.sacked[i].right, i_x_rxs.sacked[j].right
              )) begin
            highest[i] = 1'b0;
          end
        end else if (j > i) begin
          if (above_frontier[j] && seq_lt(i_x_rxs.sacked[j].left, i_x_rxs.sacked[i].left)) begin
            nearest[i] = 1'b0;
          end
          if (i_x_rxs.sacked_valid[j] && seq_lt(
                  i_x_rxs.sacked[i].right, i_x_rxs.sacked[j].right
              )) begin
            highest[i] = 1'b0;
          end
        end
      end
    end

    // Overlapping ranges may both hold the frontier, and the last one wins
    for (int i = 0; i < SACK_BLOCKS; i++) begin
      start_pick[i] = i_sack_mode && holds_frontier[i];
      for (int j = i + 1; j < SACK_BLOCKS; j++) begin
        if (holds_frontier[j]) start_pick[i] = 1'b0;
      end
    end
  end

  // Every candidate end is clipped at the recovery point before the choice
  seq_t [SACK_BLOCKS-1:0] left_end;
  seq_t [SACK_BLOCKS-1:0] right_end;
  seq_t una_mss;
  seq_t una_mss_end;

  assign una_mss = i_snd_una + i_smss;
  assign una_mss_end = seq_lt(i_snd_una + i_smss, i_x_rxs.recover) ? una_mss : i_x_rxs.recover;

  always_comb begin
    for (int i = 0; i < SACK_BLOCKS; i++) begin
      left_end[i]  = seq_min(i_x_rxs.sacked[i].left, i_x_rxs.recover);
      right_end[i] = seq_min(i_x_rxs.sacked[i].right, i_x_rxs.recover);
    end
  end

  // Hole bounds: past a SACKed range that holds the frontier, up to the next
  // SACKed range, and in SACK recovery not past the highest SACKed byte
  seq_t frontier;
  seq_t held_right;
  seq_t nearest_left;
  seq_t highest_right;
  logic bounded;
  logic capped;
  seq_t bound_end;

  assign frontier = i_reset_frontier ? i_snd_una : i_stored;
  assign bounded  = i_sack_mode && nearest != '0;
  assign capped   = i_sack_mode && i_x_rxs.in_recovery && highest != '0;

  always_comb begin
    held_right = '0;
    nearest_left = '0;
    highest_right = '0;
    for (int i = 0; i < SACK_BLOCKS; i++) begin
      held_right = held_right | ({32{start_pick[i]}} & i_x_rxs.sacked[i].right);
      nearest_left = nearest_left | ({32{nearest[i]}} & left_end[i]);
      highest_right = highest_right | ({32{highest[i]}} & right_end[i]);
    end
  end

  assign bound_end = bounded ? nearest_left : (capped ? highest_right : i_x_rxs.recover);

  always_comb begin
    if (i_sack_recovery) begin
      o_rtx_start = i_sack_start;
      o_rtx_end   = i_sack_end;
    end else begin
      o_rtx_start = start_pick != '0 ? held_right : frontier;
      o_rtx_end   = i_newreno_recovery ? una_mss_end : bound_end;
    end
  end

endmodule

// Retransmission hole of the transmit compute (X1)
//
// We bound the next hole at or above the frontier from the SACK scoreboard as
// the banks were read. The hole starts past a SACKed range that holds the
// frontier and ends at the next SACKed range, and a NewReno recovery resends
// one segment at SND.UNA. A SACK recovery takes the hole of bmj_tx_compute_sack.
module bmj_tx_compute_hole
  import bmj_pkg::*;
  import bmj_ctx_pkg::*;
(
    input rxs_t i_x_rxs,
    input seq_t i_frontier,
    input logic i_sack_mode,
    input logic i_sack_recovery,
    input logic i_newreno_recovery,
    input seq_t i_sack_start,
    input seq_t i_sack_end,
    input seq_t i_snd_una,
    input logic [31:0] i_eff_mss,
    output seq_t o_rtx_start,
    output seq_t o_rtx_end
);

  function automatic seq_t seq_min(input seq_t a, input seq_t b);
    return seq_lt(a, b) ? a : b;
  endfunction

  // Scoreboard ranges against the frontier; every compare works on the bank
  // values so the hole bounds need no chained compares
  logic [SACK_BLOCKS-1:0] holds_frontier;
  logic [SACK_BLOCKS-1:0] above_frontier;
  logic [SACK_BLOCKS-1:0] nearest;
  logic [SACK_BLOCKS-1:0] highest;

  always_comb begin
    for (int i = 0; i < SACK_BLOCKS; i++) begin
      holds_frontier[i] = i_x_rxs.sacked_valid[i] && seq_le(i_x_rxs.sacked[i].left, i_frontier) &&
          seq_lt(i_frontier, i_x_rxs.sacked[i].right);
      above_frontier[i] = i_x_rxs.sacked_valid[i] && seq_lt(i_frontier, i_x_rxs.sacked[i].left);
    end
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
  end

  // Hole bounds: past a SACKed range that holds the frontier, up to the next
  // SACKed range, and in SACK recovery not past the highest SACKed byte
  // Every candidate end is clipped at the recovery point before the choice
  seq_t [SACK_BLOCKS-1:0] left_end;
  seq_t [SACK_BLOCKS-1:0] right_end;
  seq_t una_mss;
  seq_t una_mss_end;

  assign una_mss = i_snd_una + i_eff_mss;
  assign una_mss_end = seq_min(una_mss, i_x_rxs.recover);

  always_comb begin
    for (int i = 0; i < SACK_BLOCKS; i++) begin
      left_end[i]  = seq_min(i_x_rxs.sacked[i].left, i_x_rxs.recover);
      right_end[i] = seq_min(i_x_rxs.sacked[i].right, i_x_rxs.recover);
    end
  end

  always_comb begin
    seq_t bound_end;
    logic bounded;
    o_rtx_start = i_frontier;
    bound_end = i_x_rxs.recover;
    bounded = 1'b0;
    for (int i = 0; i < SACK_BLOCKS; i++) begin
      if (i_sack_mode && holds_frontier[i]) begin
        o_rtx_start = i_x_rxs.sacked[i].right;
      end
      if (i_sack_mode && nearest[i]) begin
        bound_end = left_end[i];
        bounded   = 1'b1;
      end
    end
    for (int i = 0; i < SACK_BLOCKS; i++) begin
      if (i_sack_mode && !bounded && i_x_rxs.in_recovery && highest[i]) begin
        bound_end = right_end[i];
      end
    end
    o_rtx_end = i_newreno_recovery ? una_mss_end : bound_end;
    if (i_sack_recovery) begin
      o_rtx_start = i_sack_start;
      o_rtx_end   = i_sack_end;
    end
  end

endmodule

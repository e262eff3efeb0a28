// NextSeg and pipe for a SACK recovery (RFC 6675)
//
// X1 places the frontier among the scoreboard ranges, finds the hole at or
// above it and the rescue range, and reduces the pipe terms to carry-save
// words. Every compare is made against both frontier candidates (SND.UNA and
// the stored frontier) and the result picked after, so no compare waits for
// another. X2 adds the words and gives the cwnd - pipe >= SMSS verdict.
module bmj_tx_compute_sack
  import bmj_pkg::*;
  import bmj_ctx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_active,
    input logic i_new_epoch,
    input rxs_t i_rxs,
    input txs_t i_txs,
    input logic [31:0] i_cwnd,
    input logic [31:0] i_smss,
    output seq_t o_x1_start,
    output seq_t o_x1_end,
    output logic o_entry,
    output logic o_hole_valid,
    output logic o_hole_lost,
    output logic o_rescue_ok,
    output logic o_room_ok
);

  localparam int PIPE_W = 36;

  seq_t snd_una;
  seq_t snd_nxt;
  seq_t stored;
  logic reset_frontier;
  seq_t frontier;
  seq_t late_edge;

  assign snd_una = i_rxs.snd_una;
  assign snd_nxt = i_txs.snd_nxt;
  assign stored = i_txs.rtx_next;
  assign reset_frontier = i_new_epoch || seq_lt(stored, snd_una);
  assign frontier = reset_frontier ? snd_una : stored;

  // SND.NXT - SMSS, the rescue edge, is the one sum that takes SMSS, and the
  // compares below are made against it
  assign late_edge = snd_nxt - i_smss;


  // ---------------------------------------------------------------------------
  // X1: ranges against both frontier candidates

  logic [SACK_BLOCKS-1:0] valid;
  logic [SACK_BLOCKS-1:0] holds;
  logic [SACK_BLOCKS-1:0] above;
  logic [SACK_BLOCKS-1:0] nearest;
  logic [SACK_BLOCKS-1:0] highest;
  logic [SACK_BLOCKS-1:0] lost;
  logic [SACK_BLOCKS-1:0] ends_late;
  logic [SACK_BLOCKS-1:0] ends_below_nxt;
  logic [SACK_BLOCKS-1:0][31:0] part;

  assign valid = i_rxs.sacked_valid;

  always_comb begin
    for (int i = 0; i < SACK_BLOCKS; i++) begin
      seq_range_t range;
      logic holds_una;
      logic holds_stored;
      logic above_una;
      logic above_stored;
      range = i_rxs.sacked[i];

      holds_una = seq_le(range.left, snd_una) && seq_lt(snd_una, range.right);
      holds_stored = seq_le(range.left, stored) && seq_lt(stored, range.right);
      above_una = seq_lt(snd_una, range.left);
      above_stored = seq_lt(stored, range.left);
      holds[i] = valid[i] && (reset_frontier ? holds_una : holds_stored);
      above[i] = valid[i] && (reset_frontier ? above_una : above_stored);
      lost[i] = i_rxs.sack_sum.lost_valid && seq_le(range.left, i_rxs.sack_sum.lost_edge);

      // The range ends past SND.NXT - SMSS, so the rescue starts at its end.
      // A difference in 1 to 2^31 - 1 leaves both it and itself less one
      // positive, which takes no zero test after the sum.
      ends_late[i] = !seq_lt(range.right, late_edge) && !seq_lt(range.right - 32'd1, late_edge);
      ends_below_nxt[i] = seq_lt(range.right, snd_nxt);

      // SACKed bytes below the stored frontier; none lie below SND.UNA. The
      // four differences are taken beside the compares and picked by AND-OR,
      // which synthesis cannot fold back into one subtract behind them.
      begin
        logic counted;
        logic right_below;
        logic left_below_una;
        counted = valid[i] && !reset_frontier && seq_lt(range.left, stored);
        right_below = seq_le(range.right, stored);
        left_below_una = seq_lt(range.left, snd_una);
        part[i] = ({32{counted && right_below && left_below_una}} & (range.right - snd_una)) |
            ({32{counted && right_below && !left_below_una}} & (range.right - range.left)) |
            ({32{counted && !right_below && left_below_una}} & (stored - snd_una)) |
            ({32{counted && !right_below && !left_below_una}} & (stored - range.left));
      end
    end

    for (int i = 0; i < SACK_BLOCKS; i++) begin
      nearest[i] = above[i];
      highest[i] = valid[i];
      for (int j = 0; j < SACK_BLOCKS; j++) begin
        if (j != i && above[j] && seq_lt(i_rxs.sacked[j].left, i_rxs.sacked[i].left)) begin
          nearest[i] = 1'b0;
        end
        if (j < i && valid[j] && seq_le(i_rxs.sacked[i].right, i_rxs.sacked[j].right)) begin
          highest[i] = 1'b0;
        end
        if (j > i && valid[j] && seq_lt(i_rxs.sacked[i].right, i_rxs.sacked[j].right)) begin
          highest[i] = 1'b0;
        end
      end
    end
  end

  // Hole at or above the frontier, ending at the nearest range above it
  seq_t hole_start;
  seq_t hole_end;
  logic hole_valid;
  logic hole_lost;

  // Ranges that overlap or share a left edge may both match, and the last
  // one wins
  logic [SACK_BLOCKS-1:0] start_pick;
  logic [SACK_BLOCKS-1:0] end_pick;
  seq_t held_right;
  seq_t nearest_left;

  always_comb begin
    for (int i = 0; i < SACK_BLOCKS; i++) begin
      start_pick[i] = holds[i];
      end_pick[i] = nearest[i];
      for (int j = i + 1; j < SACK_BLOCKS; j++) begin
        if (holds[j]) start_pick[i] = 1'b0;
        if (nearest[j]) end_pick[i] = 1'b0;
      end
    end
    held_right = '0;
    nearest_left = '0;
    hole_lost = 1'b0;
    for (int i = 0; i < SACK_BLOCKS; i++) begin
      held_right = held_right | ({32{start_pick[i]}} & i_rxs.sacked[i].right);
      nearest_left = nearest_left | ({32{end_pick[i]}} & i_rxs.sacked[i].left);
      hole_lost = hole_lost | (end_pick[i] && lost[i]);
    end
  end

  assign hole_start = holds != '0 ? held_right : frontier;
  assign hole_end = nearest != '0 ? nearest_left : snd_nxt;

  assign hole_valid = above != '0;

  // Rescue range: from the latest of SND.UNA, SND.NXT - SMSS and the highest
  // SACKed right edge up to SND.NXT
  logic flight_small;
  logic has_range;
  logic highest_late;
  logic highest_below_nxt;
  seq_t highest_right;
  seq_t rescue_start;
  logic rescue_ok;

  assign flight_small = !seq_lt(snd_una, late_edge) && !seq_lt(snd_una - 32'd1, late_edge);
  assign has_range = valid != '0;

  // The pairwise orders leave at most one highest range
  always_comb begin
    highest_right = highest != '0 ? '0 : snd_una;
    highest_late = 1'b0;
    highest_below_nxt = 1'b0;
    for (int i = 0; i < SACK_BLOCKS; i++) begin
      highest_right = highest_right | ({32{highest[i]}} & i_rxs.sacked[i].right);
      highest_late = highest_late | (highest[i] && ends_late[i]);
      highest_below_nxt = highest_below_nxt | (highest[i] && ends_below_nxt[i]);
    end
  end

  assign rescue_start = (has_range && (flight_small || highest_late)) ? highest_right :
      (flight_small ? snd_una : late_edge);
  assign rescue_ok = seq_lt(i_txs.rescue_rxt, snd_una) && snd_una != snd_nxt &&
      (!has_range || highest_below_nxt);

  // The recovery's first segment goes whatever pipe is
  logic entry;

  assign entry = i_active && (i_new_epoch || i_txs.sack_entry);

  // Pipe terms known without the range positions: cwnd - SMSS - FlightSize
  // + SACKed + lost below the lost edge - (frontier - SND.UNA) - SACKed below
  // the frontier. X1 reduces them to two pairs of sum and carry words with no
  // carry chain, the two sequence differences entering at the last rows, and
  // X2 adds the four words. A term is negated as its complement plus one,
  // and the four ones go in as a constant.
  typedef struct packed {
    logic [PIPE_W-1:0] sum;
    logic [PIPE_W-1:0] carry;
  } carry_save_t;

  function automatic carry_save_t compress(input logic [PIPE_W-1:0] a, input logic [PIPE_W-1:0] b,
                                           input logic [PIPE_W-1:0] c);
    carry_save_t result;
    result.sum   = a ^ b ^ c;
    result.carry = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  localparam logic [PIPE_W-1:0] NEGATED_TERMS = PIPE_W'(3);

  logic [31:0] flight;
  logic [31:0] stored_above_una;
  logic [PIPE_W-1:0] flight_term;
  logic [PIPE_W-1:0] offset_term;
  carry_save_t base_cs;
  carry_save_t part_cs;

  // Both differences wrap in 32 bits before they are widened. The frontier
  // offset is zero at SND.UNA, and its complement then is all ones.
  assign flight = snd_nxt - snd_una;
  assign stored_above_una = stored - snd_una;
  assign flight_term = ~PIPE_W'(flight);
  assign offset_term = reset_frontier ? '1 : ~PIPE_W'(stored_above_una);

  always_comb begin
    carry_save_t row_a;
    carry_save_t row_b;
    carry_save_t row_c;
    carry_save_t row_d;
    carry_save_t row_e;
    row_a = compress(PIPE_W'(i_cwnd), ~PIPE_W'(i_smss), NEGATED_TERMS);
    row_b = compress(PIPE_W'(i_rxs.sack_sum.sacked_bytes), PIPE_W'(i_rxs.sack_sum.lost_bytes),
                     '0);
    row_c = compress(row_a.sum, row_a.carry, row_b.sum);
    row_d = compress(row_c.sum, row_c.carry, row_b.carry);
    row_e = compress(row_d.sum, row_d.carry, flight_term);
    base_cs = compress(row_e.sum, row_e.carry, offset_term);
  end

  // SACKed bytes below the frontier. The two rows are written for four ranges.
  if (SACK_BLOCKS != 4) begin : g_blocks_check
    $error("bmj_tx_compute_sack reduces exactly four SACK ranges");
  end

  always_comb begin
    carry_save_t row;
    row = compress(PIPE_W'(part[0]), PIPE_W'(part[1]), PIPE_W'(part[2]));
    part_cs = compress(row.sum, row.carry, PIPE_W'(part[3]));
  end

  assign o_x1_start = hole_valid || entry ? hole_start : rescue_start;
  assign o_x1_end = hole_valid || entry ? hole_end : snd_nxt;

  // ---------------------------------------------------------------------------
  // X1 to X2 registers

  carry_save_t x2_base_r;
  carry_save_t x2_part_r;
  logic x2_entry_r;
  logic x2_hole_valid_r;
  logic x2_hole_lost_r;
  logic x2_rescue_ok_r;

  always_ff @(posedge i_clk) begin
    x2_base_r <= base_cs;
    x2_part_r <= part_cs;
    x2_entry_r <= entry;
    x2_hole_valid_r <= hole_valid;
    x2_hole_lost_r <= hole_lost;
    x2_rescue_ok_r <= rescue_ok;
  end

  // ---------------------------------------------------------------------------
  // X2: cwnd - pipe >= SMSS

  logic signed [PIPE_W-1:0] room;

  assign room = x2_base_r.sum + x2_base_r.carry + x2_part_r.sum + x2_part_r.carry;

  assign o_room_ok = room >= 0;
  assign o_entry = x2_entry_r;
  assign o_hole_valid = x2_hole_valid_r;
  assign o_hole_lost = x2_hole_lost_r;
  assign o_rescue_ok = x2_rescue_ok_r;

  // ---------------------------------------------------------------------------
  // Assertions

`ifndef SYNTHESIS
  // The scoreboard is disjoint, so at most one range holds the frontier
  // and one range is nearest above it
  a_one_holder :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_active |-> $onehot0(holds));

  a_one_nearest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_active |-> $onehot0(nearest));

  a_hole_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_active && hole_valid) |-> seq_le(hole_end, snd_nxt));
`endif

endmodule

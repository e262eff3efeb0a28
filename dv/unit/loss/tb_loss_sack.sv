// Random ACKs with SACK blocks against the scoreboard rules
//
// Each trial sets up a held scoreboard and an ACK with random blocks (fresh,
// overlapping, touching, D-SACK below SND.UNA or inside a later block, empty),
// drives bmj_rx_tcp_ack and bmj_rx_tcp_sack as the receive compute does, and
// compares the new scoreboard and its loss summary with the byte-map model.
module tb_loss_sack;
  import bmj_pkg::*;
  import bmj_ctx_pkg::*;
  import loss_ref_pkg::*;

  localparam int TRIALS = 4000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  rx_seg_t seg;
  rxs_t rxs;
  txs_t txs;
  logic sack_ok;
  logic [15:0] smss;
  logic [3:0] dupthresh;
  logic taken;
  logic [SACK_BLOCKS-1:0] written_valid;
  sack_sum_t old_sum;

  logic [31:0] acked;
  logic ack_beyond;
  logic ack_new;
  logic ack_all;
  logic [31:0] wnd_scaled;
  logic wnd_update_ok;
  logic dup_candidate;
  logic fin_acked;
  logic recover_reached;
  logic [SACK_BLOCKS-1:0] sacked_valid;
  seq_range_t [SACK_BLOCKS-1:0] sacked;
  logic [SACK_BLOCKS-1:0] block_kept;
  logic [SACK_BLOCKS-1:0] held_kept;
  sack_sum_t sum;
  logic una_lost;

  // The segment sums and bank compares that bmj_ctx forms on the way to X1
  rx_pre_t pre;

  assign pre = rx_pre_bank(rx_pre_of(seg), seg, '0, rxs, txs);

  bmj_rx_tcp_ack u_ack (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_seg            (seg),
      .i_pre            (pre),
      .i_rxs            (rxs),
      .i_txs            (txs),
      .i_snd_ws         (4'd0),
      .i_sack_ok        (sack_ok),
      .o_acked          (acked),
      .o_ack_beyond     (ack_beyond),
      .o_ack_new        (ack_new),
      .o_ack_all        (ack_all),
      .o_wnd_scaled     (wnd_scaled),
      .o_wnd_update_ok  (wnd_update_ok),
      .o_dup_candidate  (dup_candidate),
      .o_fin_acked      (fin_acked),
      .o_recover_reached(recover_reached),
      .o_sacked_valid   (sacked_valid),
      .o_sacked         (sacked),
      .o_block_kept     (block_kept),
      .o_held_kept      (held_kept)
  );

  bmj_rx_tcp_sack u_sack (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_blocks       (seg.opts.sack),
      .i_block_kept   (block_kept),
      .i_held         (rxs.sacked),
      .i_held_kept    (held_kept),
      .i_snd_una      (rxs.snd_una),
      .i_ack          (seg.ack),
      .i_ack_new      (ack_new),
      .i_smss         (smss),
      .i_dupthresh    (dupthresh),
      .i_taken        (taken),
      .i_written_valid(written_valid),
      .i_old_sum      (old_sum),
      .o_sum          (sum),
      .o_una_lost     (una_lost)
  );

  int errors = 0;
  int lost_trials = 0;
  int held_dropped = 0;
  int dsack_seen = 0;
  int una_lost_trials = 0;

  function automatic seq_t rand_seq_in(seq_t base, int unsigned lo, int unsigned hi);
    return base + lo + ($urandom % (hi - lo + 1));
  endfunction

  // Scoreboard rule of the interface specification, on plain queues
  task automatic model_merge(input seq_t una_after, input seq_t snd_nxt, output seq_range_t out[$]);
    bit present[SACK_BLOCKS];
    bit ok[SACK_BLOCKS];
    out = {};
    for (int k = 0; k < SACK_BLOCKS; k++) begin
      present[k] = sack_ok && k < int'(seg.opts.sack_count) &&
          int'(seg.opts.sack[k].right - seg.opts.sack[k].left) > 0;
    end
    for (int k = 0; k < SACK_BLOCKS; k++) begin
      bit overlaps_later;
      overlaps_later = 1'b0;
      for (int m = k + 1; m < SACK_BLOCKS; m++) begin
        if (present[m] && int'(seg.opts.sack[m].right - seg.opts.sack[k].left) > 0 &&
            int'(seg.opts.sack[k].right - seg.opts.sack[m].left) > 0) begin
          overlaps_later = 1'b1;
        end
      end
      if (present[k] && overlaps_later) dsack_seen++;
      ok[k] = present[k] && !overlaps_later &&
          int'(seg.opts.sack[k].right - una_after) > 0 &&
          int'(snd_nxt - seg.opts.sack[k].right) >= 0;
      if (ok[k]) out.push_back(seg.opts.sack[k]);
    end
    for (int j = 0; j < SACK_BLOCKS; j++) begin
      bit touched;
      if (!sack_ok || !rxs.sacked_valid[j]) continue;
      if (int'(rxs.sacked[j].right - una_after) <= 0) continue;
      touched = 1'b0;
      for (int k = 0; k < SACK_BLOCKS; k++) begin
        if (ok[k] && int'(rxs.sacked[j].right - seg.opts.sack[k].left) >= 0 &&
            int'(seg.opts.sack[k].right - rxs.sacked[j].left) >= 0) begin
          touched = 1'b1;
        end
      end
      if (touched) continue;
      if (out.size() < SACK_BLOCKS) out.push_back(rxs.sacked[j]);
      else held_dropped++;
    end
  endtask

  task automatic one_trial(input int trial);
    seq_t una;
    seq_t nxt;
    int unsigned flight;
    int unsigned nheld;
    seq_t ack;
    seq_t una_after;
    seq_range_t expect_sb[$];
    sack_sum_t expect_sum;
    loss_ref model;

    una = $urandom;
    if (trial % 7 == 0) una = 32'hFFFF_FF00 + ($urandom % 256);
    smss = 16'(20 + $urandom % 200);
    dupthresh = ($urandom % 4 == 0) ? 4'(1 + $urandom % 5) : 4'd3;
    flight = 1 + $urandom % (24 * 200);
    nxt = una + flight;

    // Held scoreboard: disjoint, non-touching ranges above SND.UNA
    rxs = '0;
    rxs.snd_una = una;
    txs = '0;
    txs.snd_nxt = nxt;
    nheld = $urandom % (SACK_BLOCKS + 1);
    begin
      int unsigned cursor;
      int unsigned slot;
      cursor = 1 + $urandom % (flight / 8 + 1);
      slot = 0;
      for (int h = 0; h < int'(nheld); h++) begin
        int unsigned len;
        len = 1 + $urandom % (2 * smss);
        if (cursor + len >= flight) break;
        rxs.sacked_valid[slot] = 1'b1;
        rxs.sacked[slot].left = una + cursor;
        rxs.sacked[slot].right = una + cursor + len;
        slot++;
        cursor += len + 1 + $urandom % (3 * smss);
      end
      // The design keeps the scoreboard packed, but its order is arbitrary
      if (slot > 1 && $urandom % 2) begin
        seq_range_t tmp;
        tmp = rxs.sacked[0];
        rxs.sacked[0] = rxs.sacked[slot-1];
        rxs.sacked[slot-1] = tmp;
      end
    end

    // ACK: a duplicate or one that moves SND.UNA into or past held ranges
    ack = ($urandom % 2) ? una : rand_seq_in(una, 1, flight);
    seg = '0;
    seg.ack = ack;
    seg.opts.sack_count = 3'($urandom % (SACK_BLOCKS + 1));
    for (int k = 0; k < SACK_BLOCKS; k++) begin
      int unsigned kind;
      int unsigned left;
      int unsigned len;
      kind = $urandom % 8;
      left = $urandom % flight;
      len = 1 + $urandom % (3 * smss);
      case (kind)
        0: begin
          // D-SACK below SND.UNA
          seg.opts.sack[k].left = una - len;
          seg.opts.sack[k].right = una - ($urandom % 2);
        end
        1: begin
          // Empty or reversed
          seg.opts.sack[k].left = una + left;
          seg.opts.sack[k].right = una + left - ($urandom % 3);
        end
        2, 3: begin
          // Covers a held range
          int unsigned j;
          j = $urandom % SACK_BLOCKS;
          seg.opts.sack[k].left = rxs.sacked[j].left - ($urandom % 3) * smss / 2;
          seg.opts.sack[k].right = rxs.sacked[j].right + ($urandom % 3);
          if (int'(nxt - seg.opts.sack[k].right) < 0) seg.opts.sack[k].right = nxt;
        end
        4: begin
          // Inside the next block, as a D-SACK inside a SACKed range
          seg.opts.sack[k].left = una + left;
          seg.opts.sack[k].right = una + left + len;
          if (k + 1 < SACK_BLOCKS) begin
            seg.opts.sack[k+1].left = una + left - ($urandom % 4);
            seg.opts.sack[k+1].right = una + left + len + ($urandom % 4);
          end
        end
        5: begin
          // Past SND.NXT
          seg.opts.sack[k].left = nxt - ($urandom % 4);
          seg.opts.sack[k].right = nxt + 1 + ($urandom % 4);
        end
        default: begin
          seg.opts.sack[k].left = una + left;
          seg.opts.sack[k].right = una + left + len;
          if (int'(nxt - seg.opts.sack[k].right) < 0) seg.opts.sack[k].right = nxt;
        end
      endcase
    end
    sack_ok = ($urandom % 10) != 0;
    taken = ($urandom % 8) != 0;
    old_sum = {$urandom, $urandom, $urandom, $urandom};

    #1;
    una_after = (int'(ack - una) > 0) ? ack : una;
    model_merge(una_after, nxt, expect_sb);

    // Scoreboard as packed by the design
    begin
      int n;
      n = 0;
      for (int c = 0; c < SACK_BLOCKS; c++) begin
        if (sacked_valid[c]) begin
          if (n >= expect_sb.size() || sacked[c] != expect_sb[n]) begin
            $display("ERROR trial %0d: scoreboard slot %0d is %h..%h", trial, c, sacked[c].left,
                     sacked[c].right);
            errors++;
          end
          n++;
        end
      end
      if (n != expect_sb.size()) begin
        $display("ERROR trial %0d: %0d ranges kept, model has %0d", trial, n, expect_sb.size());
        errors++;
      end
    end

    written_valid = taken ? sacked_valid : (($urandom % 2) ? rxs.sacked_valid : '0);

    model = new();
    model.una = una_after;
    model.flight = nxt - una_after;
    model.smss = smss;
    model.dupthresh = dupthresh;
    model.ranges = expect_sb;
    model.build();
    if (!model.lost_is_prefix()) begin
      $display("ERROR trial %0d: model lost set is not a prefix", trial);
      errors++;
    end
    if (!taken) expect_sum = (written_valid == '0) ? '0 : old_sum;
    else expect_sum = model.summary();

    @(posedge clk);
    #1;

    // IsLost of SND.UNA after this ACK, which starts a recovery on a duplicate ACK
    begin
      bit expect_una_lost;
      expect_una_lost = taken && model.flight > 0 && model.is_lost(0);
      if (una_lost != expect_una_lost) begin
        $display("ERROR trial %0d: SND.UNA lost %0d, model %0d", trial, una_lost, expect_una_lost);
        errors++;
      end
      if (expect_una_lost && ack == una) una_lost_trials++;
    end

    if (!taken) begin
      if (sum != expect_sum) begin
        $display("ERROR trial %0d: untaken summary %h, expected %h", trial, sum, expect_sum);
        errors++;
      end
    end else begin
      if (sum.sacked_bytes != expect_sum.sacked_bytes) begin
        $display("ERROR trial %0d: SACKed bytes %0d, model %0d", trial, sum.sacked_bytes,
                 expect_sum.sacked_bytes);
        errors++;
      end
      if (sum.lost_valid != expect_sum.lost_valid) begin
        $display("ERROR trial %0d: lost_valid %0d, model %0d", trial, sum.lost_valid,
                 expect_sum.lost_valid);
        errors++;
      end
      if (expect_sum.lost_valid) begin
        lost_trials++;
        if (sum.lost_bytes != expect_sum.lost_bytes) begin
          $display("ERROR trial %0d: lost bytes %0d, model %0d", trial, sum.lost_bytes,
                   expect_sum.lost_bytes);
          errors++;
        end
      end
      for (int unsigned b = 0; b < model.flight; b++) begin
        bit dut_lost;
        if (model.sacked[b]) continue;
        dut_lost = sum.lost_valid && int'(sum.lost_edge - (una_after + b)) > 0;
        if (dut_lost != model.is_lost(b)) begin
          $display("ERROR trial %0d: byte +%0d lost %0d, model %0d (edge +%0d)", trial, b,
                   dut_lost, model.is_lost(b), sum.lost_edge - una_after);
          errors++;
          break;
        end
      end
    end
  endtask

  initial begin
    seg = '0;
    rxs = '0;
    txs = '0;
    sack_ok = 1'b0;
    smss = 16'd100;
    dupthresh = 4'd3;
    taken = 1'b0;
    written_valid = '0;
    old_sum = '0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    for (int t = 0; t < TRIALS && errors < 20; t++) begin
      @(negedge clk);
      one_trial(t);
    end
    $display("%0d trials, %0d with lost bytes, %0d D-SACK blocks, %0d held ranges dropped, %0d duplicate ACKs making SND.UNA lost",
             TRIALS, lost_trials, dsack_seen, held_dropped, una_lost_trials);
    if (lost_trials < TRIALS / 10 || dsack_seen == 0 || held_dropped == 0 ||
        una_lost_trials < TRIALS / 20) begin
      $display("ERROR: too few interesting trials");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

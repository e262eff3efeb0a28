// Random scoreboards against NextSeg and pipe of a SACK recovery
//
// Each trial builds a scoreboard, its loss summary from the byte-map model, a
// frontier, cwnd and rescue state, and checks the range bmj_tx_compute_sack
// offers in X1 and its hole, rescue and cwnd - pipe verdicts in X2 against
// NextSeg and SetPipe evaluated byte by byte.
module tb_loss_nextseg;
  import bmj_pkg::*;
  import bmj_ctx_pkg::*;
  import loss_ref_pkg::*;

  localparam int TRIALS = 4000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic active;
  logic new_epoch;
  rxs_t rxs;
  txs_t txs;
  logic [31:0] cwnd;
  logic [31:0] smss;
  seq_t x1_start;
  seq_t x1_end;
  logic entry;
  logic hole_valid;
  logic hole_lost;
  logic rescue_ok;
  logic room_ok;

  bmj_tx_compute_sack u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_active     (active),
      .i_new_epoch  (new_epoch),
      .i_rxs        (rxs),
      .i_txs        (txs),
      .i_cwnd       (cwnd),
      .i_smss       (smss),
      .o_x1_start   (x1_start),
      .o_x1_end     (x1_end),
      .o_entry      (entry),
      .o_hole_valid (hole_valid),
      .o_hole_lost  (hole_lost),
      .o_rescue_ok  (rescue_ok),
      .o_room_ok    (room_ok)
  );

  int errors = 0;
  int seen_lost_hole = 0;
  int seen_clean_hole = 0;
  int seen_rescue = 0;
  int seen_room = 0;
  int seen_no_room = 0;

  task automatic check(input int trial, input string what, input longint got, input longint want);
    if (got != want) begin
      $display("ERROR trial %0d: %s is %0d, model %0d", trial, what, got, want);
      errors++;
    end
  endtask

  task automatic one_trial(input int trial);
    seq_t una;
    seq_t nxt;
    int unsigned flight;
    int unsigned frontier_off;
    int unsigned hole_off;
    int unsigned hole_end_off;
    int unsigned any_off;
    bit want_hole;
    bit want_lost;
    bit want_entry;
    bit want_rescue;
    bit want_room;
    int unsigned highest_off;
    int rescue_off;
    int unsigned want_start;
    int unsigned want_end;
    longint pipe;
    loss_ref model;
    int slots[SACK_BLOCKS];

    una = $urandom;
    if (trial % 5 == 0) una = 32'hFFFF_FFFF - ($urandom % 3000);
    smss = 20 + $urandom % 200;
    flight = 1 + $urandom % (24 * smss);
    nxt = una + flight;

    model = new();
    model.una = una;
    model.flight = flight;
    model.smss = smss;
    model.dupthresh = ($urandom % 4 == 0) ? 1 + $urandom % 5 : 3;

    // Disjoint, non-touching ranges in (SND.UNA, SND.NXT], in random slots
    rxs = '0;
    rxs.snd_una = una;
    begin
      int unsigned cursor;
      int unsigned n;
      cursor = 1 + $urandom % (2 * smss);
      n = $urandom % (SACK_BLOCKS + 1);
      for (int r = 0; r < int'(n); r++) begin
        seq_range_t range;
        int unsigned len;
        len = 1 + $urandom % (3 * smss);
        if (cursor + len > flight) break;
        range.left = una + cursor;
        range.right = una + cursor + len;
        model.ranges.push_back(range);
        cursor += len + 1 + $urandom % (2 * smss);
      end
      for (int s = 0; s < SACK_BLOCKS; s++) slots[s] = s;
      slots.shuffle();
      foreach (model.ranges[r]) begin
        rxs.sacked_valid[slots[r]] = 1'b1;
        rxs.sacked[slots[r]] = model.ranges[r];
      end
      for (int s = 0; s < SACK_BLOCKS; s++) begin
        if (!rxs.sacked_valid[s]) rxs.sacked[s] = {$urandom, $urandom};
      end
    end
    model.build();
    rxs.sack_sum = model.summary();

    txs = '0;
    txs.snd_nxt = nxt;
    txs.rtx_next = una + ($urandom % (flight + 1)) - (($urandom % 4 == 0) ? $urandom % 300 : 0);
    txs.sack_entry = ($urandom % 4) == 0;
    txs.rescue_rxt = ($urandom % 2) ? una - 1 - ($urandom % 100) : una + ($urandom % 100);
    new_epoch = ($urandom % 4) == 0;
    active = ($urandom % 8) != 0;
    cwnd = $urandom % (2 * flight + 4 * smss);

    // Reference: frontier, hole, rescue and pipe byte by byte
    frontier_off = (new_epoch || int'(txs.rtx_next - una) < 0) ? 0 : txs.rtx_next - una;
    highest_off = 0;
    foreach (model.ranges[r]) begin
      if (model.ranges[r].right - una > highest_off) highest_off = model.ranges[r].right - una;
    end
    want_hole = 1'b0;
    hole_off = 0;
    hole_end_off = flight;
    for (int unsigned b = frontier_off; b < highest_off; b++) begin
      if (!model.sacked[b]) begin
        want_hole = 1'b1;
        hole_off = b;
        break;
      end
    end
    if (want_hole) begin
      hole_end_off = hole_off;
      while (!model.sacked[hole_end_off]) hole_end_off++;
    end
    want_lost = want_hole && model.is_lost(hole_off);
    any_off = frontier_off;
    while (any_off < flight && model.sacked[any_off]) any_off++;

    want_entry = active && (new_epoch || txs.sack_entry);
    want_rescue = int'(txs.rescue_rxt - una) < 0 && flight != 0 && !model.sacked[flight-1];
    rescue_off = int'(flight) - int'(smss);
    if (rescue_off < 0) rescue_off = 0;
    if (int'(highest_off) > rescue_off) rescue_off = highest_off;

    if (want_hole) begin
      want_start = hole_off;
      want_end = hole_end_off;
    end else if (want_entry) begin
      want_start = any_off;
      want_end = flight;
    end else begin
      want_start = rescue_off;
      want_end = flight;
    end

    pipe = model.pipe(frontier_off);
    want_room = longint'(cwnd) - pipe >= longint'(smss);

    #1;
    check(trial, "X1 start", 32'(x1_start - una), want_start);
    check(trial, "X1 end", 32'(x1_end - una), want_end);

    @(posedge clk);
    #1;
    check(trial, "entry", entry, want_entry);
    check(trial, "hole_valid", hole_valid, want_hole);
    if (want_hole) check(trial, "hole_lost", hole_lost, want_lost);
    if (!want_hole) check(trial, "rescue_ok", rescue_ok, want_rescue);
    check(trial, "room_ok", room_ok, want_room);
    if (errors != 0 && errors < 3) begin
      $display("  una %h nxt +%0d smss %0d dt %0d frontier +%0d cwnd %0d pipe %0d", una, flight,
               smss, model.dupthresh, frontier_off, cwnd, pipe);
      foreach (model.ranges[r]) begin
        $display("  range +%0d..+%0d", model.ranges[r].left - una, model.ranges[r].right - una);
      end
    end

    seen_lost_hole += want_hole && want_lost;
    seen_clean_hole += want_hole && !want_lost;
    seen_rescue += !want_hole && want_rescue;
    seen_room += want_room;
    seen_no_room += !want_room;
  endtask

  initial begin
    active = 1'b0;
    new_epoch = 1'b0;
    rxs = '0;
    txs = '0;
    cwnd = '0;
    smss = 32'd100;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    for (int t = 0; t < TRIALS && errors < 20; t++) begin
      @(negedge clk);
      one_trial(t);
    end
    $display("%0d trials: %0d lost holes, %0d holes not lost, %0d rescues, room %0d/%0d", TRIALS,
             seen_lost_hole, seen_clean_hole, seen_rescue, seen_room, seen_no_room);
    if (seen_lost_hole < 100 || seen_clean_hole < 100 || seen_rescue < 50 || seen_room < 100 ||
        seen_no_room < 100) begin
      $display("ERROR: too few interesting trials");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

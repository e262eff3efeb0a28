// Testbench of bmj_stats_lane against its own per-connection counts
module tb_stats_lane;
  import bmj_pkg::*;
  import bmj_stats_pkg::*;

  parameter int N_CONN = 64;
  parameter int N_OPS = 200000;
  localparam int ID_W = width_of(N_CONN);
  localparam int LATENCY = 4;
  localparam int N_HOT = 4;

  logic clk;
  logic rst_n;
  logic init_done;
  logic op_valid;
  count_op_t op;
  logic out_valid;
  logic [ID_W-1:0] out_id;
  conn_count_t out_count;

  bmj_stats_lane #(
      .N_CONN(N_CONN)
  ) dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .o_init_done(init_done),
      .i_op_valid (op_valid),
      .i_op       (op),
      .o_valid    (out_valid),
      .o_id       (out_id),
      .o_count    (out_count)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  typedef struct {
    int id;
    int cycle;
    conn_count_t count;
  } expect_t;

  int errors = 0;
  int cycle = 0;
  int checked = 0;
  conn_count_t model[N_CONN];
  expect_t pending[$];
  int hot[N_HOT];
  int recent[LATENCY];

  // Coverage: forwarding distance, carries out of the low halves, clears
  // right behind an update, reads
  int fwd_hits[LATENCY+1];
  int segs_carries = 0;
  int bytes_carries = 0;
  int wraps_64 = 0;
  int clears_behind = 0;
  int reads = 0;

  function automatic void fail(input string msg);
    $display("ERROR at cycle %0d: %s", cycle, msg);
    errors++;
    if (errors > 20) begin
      $display("TEST FAILED");
      $finish;
    end
  endfunction

  function automatic void apply(input count_op_t o);
    int id;
    conn_count_t c;
    id = int'(o.id);
    c = model[id];
    if (o.clear) begin
      c = '0;
    end else begin
      if (o.seg && (c.segs[31:0] == '1)) segs_carries++;
      if ({32'd0, c.bytes[31:0]} + 64'(o.bytes) > 64'hFFFF_FFFF) bytes_carries++;
      if (o.seg && (c.segs == '1)) wraps_64++;
      c.segs = c.segs + 64'(o.seg);
      c.bytes = c.bytes + 64'(o.bytes);
      c.marked = c.marked + 32'(o.mark);
    end
    model[id] = c;
  endfunction

  // Values close to a wrap, written behind the lane's back while it is idle
  task automatic preload(input int id, input bit near_64);
    conn_count_t c;
    c.segs = near_64 ? 64'hFFFF_FFFF_FFFF_FFFD : {32'($urandom), 32'hFFFF_FFFF - 32'($urandom % 4)};
    c.bytes = {32'($urandom), 32'hFFFF_FFFF - 32'($urandom % 200000)};
    c.marked = 32'hFFFF_FFFF - 32'($urandom % 4);
    dut.u_ram.g_array.mem_r[id] = c;
    model[id] = c;
  endtask

  function automatic int pick_id();
    if (($urandom % 8) != 0) return hot[$urandom % N_HOT];
    return int'($urandom % N_CONN);
  endfunction

  function automatic count_op_t random_op(input int id);
    count_op_t o;
    int kind;
    o = '0;
    o.id = conn_id_t'(id);
    kind = int'($urandom % 100);
    if (kind < 6) begin
      o.clear = 1'b1;
    end else if (kind < 20) begin
      reads++;
    end else begin
      o.seg = 1'($urandom);
      o.mark = 1'($urandom);
      kind = int'($urandom % 4);
      if (kind == 0) o.bytes = '0;
      else if (kind == 1) o.bytes = 16'($urandom % 64);
      else o.bytes = 16'($urandom);
    end
    return o;
  endfunction

  // Outputs are compared, then the next operation is driven, at each falling edge
  initial begin
    int issued;
    int gap;
    rst_n = 1'b0;
    op_valid = 1'b0;
    op = '0;
    foreach (model[i]) model[i] = '0;
    foreach (recent[i]) recent[i] = -1;
    foreach (fwd_hits[i]) fwd_hits[i] = 0;
    for (int h = 0; h < N_HOT; h++) hot[h] = (h == N_HOT - 1) ? N_CONN - 1 : int'($urandom % N_CONN);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Sweep: init done after one write per word, and not before
    for (int i = 0; i < N_CONN; i++) begin
      @(negedge clk);
      if (init_done && i < N_CONN - 1) fail($sformatf("init done after %0d cycles", i + 1));
    end
    repeat (2) @(negedge clk);
    if (!init_done) fail("init not done after the sweep");

    issued = 0;
    gap = 0;
    while (issued < N_OPS || pending.size() != 0) begin
      @(negedge clk);
      cycle++;

      if (out_valid) begin
        expect_t e;
        if (pending.size() == 0) begin
          fail("output with no operation");
        end else begin
          e = pending.pop_front();
          if (cycle - e.cycle != LATENCY) fail($sformatf("latency %0d", cycle - e.cycle));
          if (int'(out_id) != e.id) fail($sformatf("id %0d, expected %0d", out_id, e.id));
          if (out_count !== e.count) begin
            fail($sformatf("id %0d: segs %0h bytes %0h marked %0h, expected %0h %0h %0h", e.id,
                           out_count.segs, out_count.bytes, out_count.marked, e.count.segs,
                           e.count.bytes, e.count.marked));
          end
          checked++;
        end
      end

      op_valid = 1'b0;
      op = '0;
      if (issued < N_OPS) begin
        // Idle stretches let the pipeline drain for a preload
        if (gap > 0) begin
          gap--;
          if (gap == 0 && pending.size() == 0) begin
            for (int h = 0; h < N_HOT; h++) preload(hot[h], ($urandom % 4) == 0);
          end
        end else if (($urandom % 4000) == 0) begin
          gap = 8;
        end else if (($urandom % 4) != 0) begin
          expect_t e;
          int id;
          id = pick_id();
          op = random_op(id);
          op_valid = 1'b1;
          for (int d = 0; d < LATENCY; d++) begin
            if (recent[d] == id) begin
              fwd_hits[d+1]++;
              if (op.clear) clears_behind++;
              break;
            end
          end
          apply(op);
          e.id = id;
          e.cycle = cycle;
          e.count = model[id];
          pending.push_back(e);
          issued++;
        end
      end
      for (int d = LATENCY - 1; d > 0; d--) recent[d] = recent[d-1];
      recent[0] = op_valid ? int'(op.id) : -1;

      if (cycle > 4 * N_OPS + 1000) begin
        fail("timed out");
        break;
      end
    end

    $display("checked %0d outputs, forwarding at distance 1..4: %0d %0d %0d %0d", checked,
             fwd_hits[1], fwd_hits[2], fwd_hits[3], fwd_hits[4]);
    $display("carries: segs %0d bytes %0d, 64-bit wraps %0d, clears right behind %0d, reads %0d",
             segs_carries, bytes_carries, wraps_64, clears_behind, reads);
    for (int d = 1; d <= LATENCY; d++) begin
      if (fwd_hits[d] < 100) fail($sformatf("only %0d operations at distance %0d", fwd_hits[d], d));
    end
    if (segs_carries < N_OPS / 20000) fail("too few carries out of the low segment count");
    if (bytes_carries < N_OPS / 2000) fail("too few carries out of the low byte count");
    if (wraps_64 < 1) fail("no 64-bit wrap");
    if (clears_behind < 100) fail("too few clears right behind an operation");
    if (checked != N_OPS) fail($sformatf("%0d outputs for %0d operations", checked, N_OPS));

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

// Testbench of bmj_stats read through bmj_host_regs, against its own counts
module tb_stats;
  import bmj_pkg::*;
  import bmj_host_pkg::*;

  parameter int DATA_W = 256;
  localparam int BYTES = DATA_W / 8;
  localparam int STAT_BASE = 'h0080;
  // Counters of a cycle are visible to a read issued this many cycles later
  localparam int READ_SLACK = 6;

  logic clk;
  logic rst_n;
  logic [N_STATS-1:0] inc;
  logic rx_beat;
  logic [BYTES-1:0] rx_keep;
  logic tx_beat;
  logic [BYTES-1:0] tx_keep;
  logic alloc_valid;
  logic release_valid;
  logic state_valid;
  cpl_req_t state;
  logic [STAT_INDEX_W-1:0] rd_idx;
  logic [63:0] rd_value;

  logic [LITE_ADDR_W-1:0] araddr;
  logic arvalid;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready;
  cfg_t cfg;
  logic awready;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic qp_wr_valid;
  qp_wr_t qp_wr;
  logic qp_rd_valid;
  qp_rd_t qp_rd;

  bmj_stats #(
      .DATA_W(DATA_W)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_inc          (inc),
      .i_rx_beat      (rx_beat),
      .i_rx_keep      (rx_keep),
      .i_tx_beat      (tx_beat),
      .i_tx_keep      (tx_keep),
      .i_alloc_valid  (alloc_valid),
      .i_release_valid(release_valid),
      .i_state_valid  (state_valid),
      .i_state        (state),
      .i_rd_idx       (rd_idx),
      .o_rd_value     (rd_value)
  );

  bmj_host_regs #(
      .DATA_W(DATA_W)
  ) u_regs (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_init_done    (1'b1),
      .o_cfg          (cfg),
      .i_s_awaddr     ('0),
      .i_s_awvalid    (1'b0),
      .o_s_awready    (awready),
      .i_s_wdata      ('0),
      .i_s_wstrb      ('0),
      .i_s_wvalid     (1'b0),
      .o_s_wready     (wready),
      .o_s_bresp      (bresp),
      .o_s_bvalid     (bvalid),
      .i_s_bready     (1'b1),
      .i_s_araddr     (araddr),
      .i_s_arvalid    (arvalid),
      .o_s_arready    (arready),
      .o_s_rdata      (rdata),
      .o_s_rresp      (rresp),
      .o_s_rvalid     (rvalid),
      .i_s_rready     (rready),
      .o_qp_wr_valid  (qp_wr_valid),
      .o_qp_wr        (qp_wr),
      .o_qp_rd_valid  (qp_rd_valid),
      .o_qp_rd        (qp_rd),
      .i_qp_rd_data   ('0),
      .o_stat_rd_idx  (rd_idx),
      .i_stat_rd_value(rd_value),
      .i_status       ('0)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int errors = 0;
  int cycle = 0;
  int reads = 0;
  int sweep_targets[2] = '{int'(STAT_TX_PURE_ACKS), int'(STAT_RX_BYTES)};

  function automatic void fail(input string msg);
    $display("ERROR at cycle %0d: %s", cycle, msg);
    errors++;
  endfunction

  // Reference counts, and their history for reads taken under traffic
  longint unsigned model[N_STATS];
  longint unsigned history[int][N_STATS];

  function automatic bit derived(input int i);
    return i == int'(STAT_RX_BYTES) || i == int'(STAT_TX_BYTES);
  endfunction

  function automatic int popcount(input logic [BYTES-1:0] keep);
    int n;
    n = 0;
    for (int lane = 0; lane < BYTES; lane++) n += int'(keep[lane]);
    return n;
  endfunction

  // The inputs driven for a cycle are counted once that cycle's edge has taken them
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      for (int i = 0; i < N_STATS; i++) begin
        if (inc[i] && !derived(i)) model[i]++;
      end
      if (rx_beat) model[STAT_RX_BYTES] += longint'(popcount(rx_keep));
      if (tx_beat) model[STAT_TX_BYTES] += longint'(popcount(tx_keep));
      if (alloc_valid && !inc[STAT_CONN_OPENED]) model[STAT_CONN_OPENED]++;
      if (release_valid && !inc[STAT_CONN_CLOSED]) model[STAT_CONN_CLOSED]++;
      if (state_valid && state.kind == CQ_STATE && state.status == ST_RESET &&
          !inc[STAT_CONN_RESET]) begin
        model[STAT_CONN_RESET]++;
      end
      if (state_valid && state.kind == CQ_STATE && state.status == ST_TIMEOUT &&
          !inc[STAT_CONN_TIMEOUT]) begin
        model[STAT_CONN_TIMEOUT]++;
      end
    end
    history[cycle] = model;
    if (history.exists(cycle - 4000)) history.delete(cycle - 4000);
  end

  task automatic idle_inputs();
    inc = '0;
    rx_beat = 1'b0;
    rx_keep = '0;
    tx_beat = 1'b0;
    tx_keep = '0;
    alloc_valid = 1'b0;
    release_valid = 1'b0;
    state_valid = 1'b0;
    state = '0;
  endtask

  // AXI4-Lite read, returning the cycles of the address and data handshakes
  task automatic lite_read(input int addr, output logic [31:0] data, output int ar_cycle,
                           output int r_cycle);
    @(negedge clk);
    araddr  = LITE_ADDR_W'(addr);
    arvalid = 1'b1;
    do @(posedge clk); while (!arready);
    ar_cycle = cycle - 1;
    @(negedge clk);
    arvalid = 1'b0;
    rready  = 1'b1;
    do @(posedge clk); while (!rvalid);
    r_cycle = cycle - 1;
    data = rdata;
    if (rresp != 2'b00) fail($sformatf("read of %h answered %0d", addr, rresp));
    @(negedge clk);
    rready = 1'b0;
    reads++;
  endtask

  // A counter through STAT_LO then STAT_HI; the pair must be one value
  task automatic read_counter(input int i, output longint unsigned value, output int ar_cycle,
                              output int r_cycle);
    logic [31:0] low;
    logic [31:0] high;
    int hi_ar;
    int hi_r;
    lite_read(STAT_BASE + 8 * i, low, ar_cycle, r_cycle);
    lite_read(STAT_BASE + 8 * i + 4, high, hi_ar, hi_r);
    value = {high, low};
  endtask

  task automatic check_quiet(input string what);
    repeat (READ_SLACK) @(negedge clk);
    for (int i = 0; i < N_STATS; i++) begin
      longint unsigned value;
      int ar_cycle;
      int r_cycle;
      read_counter(i, value, ar_cycle, r_cycle);
      if (value != model[i]) begin
        fail($sformatf("%s: counter %0d reads %0d, expected %0d", what, i, value, model[i]));
      end
    end
  endtask

  // A read under traffic lies between the counts before its request and at its answer,
  // so a torn pair shows up as a jump of 2^32
  task automatic check_under_traffic(input int i, input string what);
    longint unsigned value;
    int ar_cycle;
    int r_cycle;
    longint unsigned lower;
    longint unsigned upper;
    read_counter(i, value, ar_cycle, r_cycle);
    lower = history[ar_cycle-READ_SLACK][i];
    upper = history[r_cycle+1][i];
    // Modulo 2^64, so a window across the wrap of all 64 bits works too
    if (value - lower > upper - lower) begin
      fail($sformatf("%s: counter %0d reads %h, expected %h to %h", what, i, value, lower, upper));
    end
  endtask

  // Random traffic on every source, with the byte counters' bits never set by a unit
  task automatic random_cycle(input int rate);
    for (int i = 0; i < N_STATS; i++) begin
      inc[i] = !derived(i) && ($urandom_range(0, 99) < rate);
    end
    rx_beat = ($urandom_range(0, 99) < rate);
    rx_keep = BYTES'($urandom());
    if ($urandom_range(0, 1) != 0) rx_keep = '1;
    tx_beat = ($urandom_range(0, 99) < rate);
    tx_keep = '1 >> $urandom_range(0, BYTES - 1);
    alloc_valid = ($urandom_range(0, 99) < rate);
    release_valid = ($urandom_range(0, 99) < rate);
    state_valid = ($urandom_range(0, 99) < rate);
    state = '0;
    state.kind = cq_kind_e'($urandom_range(1, 6));
    state.status = status_e'($urandom_range(0, 12));
    if ($urandom_range(0, 1) != 0) begin
      state.kind = CQ_STATE;
      state.status = ($urandom_range(0, 1) != 0) ? ST_RESET : ST_TIMEOUT;
    end
  endtask

  // Place counter i just below a carry of its low half, then let the history catch up
  task automatic preload(input int i, input logic [31:0] high, input logic [31:0] low);
    @(negedge clk);
    dut.low_r[i] = low;
    dut.high_r[i] = high;
    model[i] = {high, low};
    repeat (READ_SLACK + 2) @(negedge clk);
  endtask

  initial begin
    rst_n   = 1'b0;
    araddr  = '0;
    arvalid = 1'b0;
    rready  = 1'b0;
    idle_inputs();
    repeat (4) @(negedge clk);
    if (arready) fail("arready in reset");
    rst_n = 1'b1;
    foreach (model[i]) model[i] = 0;
    repeat (2) @(negedge clk);

    // Reset value, then each source alone with a count of its own
    check_quiet("after reset");
    for (int i = 0; i < N_STATS; i++) begin
      for (int n = 0; n <= i % 7; n++) begin
        @(negedge clk);
        idle_inputs();
        if (i == int'(STAT_RX_BYTES)) begin
          rx_beat = 1'b1;
          rx_keep = '1 >> n;
        end else if (i == int'(STAT_TX_BYTES)) begin
          tx_beat = 1'b1;
          tx_keep = '1 >> (n + 3);
        end else begin
          inc[i] = 1'b1;
        end
      end
      @(negedge clk);
      idle_inputs();
      check_quiet($sformatf("after counter %0d alone", i));
    end

    // Derived sources: allocation, release, and state completions by kind and status
    for (int n = 0; n < 40; n++) begin
      @(negedge clk);
      idle_inputs();
      alloc_valid = ($urandom_range(0, 1) != 0);
      release_valid = ($urandom_range(0, 1) != 0);
      state_valid = 1'b1;
      state.kind = ($urandom_range(0, 2) != 0) ? CQ_STATE : CQ_CMD;
      state.status = status_e'($urandom_range(0, 12));
      if (n % 3 == 0) inc[STAT_CONN_OPENED] = 1'b1;
    end
    @(negedge clk);
    idle_inputs();
    check_quiet("after connection events");

    // Random traffic with reads under way
    for (int n = 0; n < 3000; n++) begin
      @(negedge clk);
      random_cycle(30);
      if (n % 300 == 299) begin
        fork
          begin
            for (int k = 0; k < 20; k++) begin
              @(negedge clk);
              random_cycle(30);
            end
          end
          check_under_traffic($urandom_range(0, N_STATS - 1), "random traffic");
        join
      end
    end
    @(negedge clk);
    idle_inputs();
    check_quiet("after random traffic");

    // Carries: event and byte counters driven every cycle across the low half's wrap,
    // read back to back, one of them also wrapping all 64 bits
    begin
      int targets[4];
      logic [31:0] highs[4];
      targets = '{int'(STAT_RX_EXC), int'(STAT_RX_BYTES), int'(STAT_TX_BYTES), 40};
      highs = '{32'h0000_0007, 32'h1234_5678, 32'hFFFF_FFFF, 32'h0000_0000};
      foreach (targets[t]) begin
        int i;
        i = targets[t];
        if (derived(i)) preload(i, highs[t], 32'hFFFF_FFFF - 32'(20 * BYTES + t));
        else preload(i, highs[t], 32'hFFFF_FFFF - 32'(40 + 7 * t));
        fork
          begin
            for (int n = 0; n < 400; n++) begin
              @(negedge clk);
              idle_inputs();
              if (i == int'(STAT_RX_BYTES)) begin
                rx_beat = 1'b1;
                rx_keep = ($urandom_range(0, 3) != 0) ? '1 : BYTES'($urandom());
              end else if (i == int'(STAT_TX_BYTES)) begin
                tx_beat = 1'b1;
                tx_keep = '1;
              end else begin
                inc[i] = 1'b1;
              end
            end
            @(negedge clk);
            idle_inputs();
          end
          for (int k = 0; k < 60; k++) begin
            check_under_traffic(i, $sformatf("carry of counter %0d", i));
          end
        join
        if (model[i][31:0] > 32'h0010_0000) fail($sformatf("counter %0d did not wrap", i));
      end
      check_quiet("after carries");
    end

    // The wrap placed at every offset from the read request, so one read meets the
    // cycle in which the carry is still on its way to the high half
    foreach (sweep_targets[t]) begin
      int i;
      i = sweep_targets[t];
      for (int k = 0; k < 24; k++) begin
        repeat (READ_SLACK) @(negedge clk);
        preload(i, 32'h0000_00A0 + 32'(k), 32'hFFFF_FFFF - 32'(derived(i) ? k * BYTES : k));
        fork
          begin
            for (int n = 0; n < 40; n++) begin
              @(negedge clk);
              idle_inputs();
              if (i == int'(STAT_RX_BYTES)) begin
                rx_beat = 1'b1;
                rx_keep = '1;
              end else begin
                inc[i] = 1'b1;
              end
            end
            @(negedge clk);
            idle_inputs();
          end
          check_under_traffic(i, $sformatf("carry %0d cycles after the request", k));
        join
      end
    end
    check_quiet("after the carry sweep");

    // Addresses past the last counter read zero
    begin
      logic [31:0] data;
      int a;
      int r;
      lite_read(STAT_BASE + 8 * N_STATS, data, a, r);
      if (data != 0) fail($sformatf("read past the counters gives %h", data));
    end

    $display("%0d register reads checked", reads);
    if (errors != 0) begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #4000000;
    $display("TEST FAILED");
    $fatal(1, "watchdog expired");
  end

endmodule

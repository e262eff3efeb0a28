// Random drive of the bmj_ctx formal harness
module tb_ctx_formal;
  import bmj_pkg::*;

  localparam int N_CONN = 4;
  localparam int CYCLES = 100000;
  localparam int RXQ_LIMIT = 24;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic rx_valid = 1'b0;
  rx_event_t rx_event = '0;
  logic verdict_valid = 1'b0;
  logic [SLOT_W-1:0] verdict_slot;
  logic verdict_ok;
  logic tmr_valid = 1'b0;
  tmr_event_t tmr_event = '0;
  logic tx_valid = 1'b0;
  tx_event_t tx_event = '0;
  logic host_valid = 1'b0;
  host_event_t host_event = '0;
  logic queues_ok = 1'b0;
  logic seg_space_ok = 1'b0;
  logic tmpl_we = 1'b0;
  logic rxs_we = 1'b0;
  logic cong_we = 1'b0;
  logic txs_we = 1'b0;

  always #1 clk = !clk;

  bmj_ctx_formal #(
      .N_CONN(N_CONN)
  ) u_formal (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_rx_valid     (rx_valid),
      .i_rx_event     (rx_event),
      .i_verdict_valid(verdict_valid),
      .i_verdict_slot (verdict_slot),
      .i_verdict_ok   (verdict_ok),
      .i_tmr_valid    (tmr_valid),
      .i_tmr_event    (tmr_event),
      .i_tx_valid     (tx_valid),
      .i_tx_event     (tx_event),
      .i_host_valid   (host_valid),
      .i_host_event   (host_event),
      .i_queues_ok    (queues_ok),
      .i_seg_space_ok (seg_space_ok),
      .i_tmpl_we      (tmpl_we),
      .i_rxs_we       (rxs_we),
      .i_cong_we      (cong_we),
      .i_txs_we       (txs_we)
  );

  function automatic conn_id_t any_conn();
    return conn_id_t'($urandom_range(N_CONN - 1));
  endfunction

  function automatic opcode_e any_op();
    opcode_e ops[8] = '{
        OP_NOP,
        OP_LISTEN,
        OP_CONNECT,
        OP_OFFLOAD,
        OP_POST_RECV,
        OP_CLOSE,
        OP_ABORT,
        OP_UNLISTEN
    };
    return ops[$urandom_range(7)];
  endfunction

  // Ports that were offered and not taken at the last edge
  logic tmr_held_r = 1'b0;
  logic tx_held_r = 1'b0;
  logic host_held_r = 1'b0;
  logic [SLOT_W-1:0] slot_r = '0;

  always_ff @(posedge clk) begin
    tmr_held_r  <= rst_n && tmr_valid && !u_formal.tmr_ready;
    tx_held_r   <= rst_n && tx_valid && !u_formal.tx_ready;
    host_held_r <= rst_n && host_valid && !u_formal.host_ready;
    if (rx_valid) begin
      slot_r <= slot_r + 1'b1;
    end
  end

  // Newest incarnation written per connection, so that most events are live
  inc_t inc_of[N_CONN];

  initial begin
    foreach (inc_of[i]) begin
      inc_of[i] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (u_formal.u_ctx.tmpl_wr) begin
      inc_of[u_formal.u_ctx.wr_addr] <= u_formal.w_tmpl_word.inc;
    end
  end

  function automatic inc_t any_inc(input conn_id_t conn);
    return ($urandom_range(99) < 90) ? inc_of[conn[$clog2(N_CONN)-1:0]] : inc_t'($urandom());
  endfunction

  // Stimulus
  // Receive events take frame slots in turn and get their verdict as they
  // enter, and the queue is kept below RXQ_LIMIT so that no slot is reused
  // while its event is still in the pipeline. Bank writes come only at W, and
  // an allocating event writes every bank, as the computes do. Most events
  // carry the newest incarnation of their connection, so that they are live.
  initial begin
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      conn_id_t conn;
      @(negedge clk);
      rst_n <= 1'b1;
      rx_valid <= ($urandom_range(
          99
      ) < 30) && u_formal.u_ctx.rxq_ready && (int'(u_formal.u_ctx.rxq_count) < RXQ_LIMIT);
      for (int i = 0; i < $bits(rx_event_t); i += 32) begin
        rx_event[i+:32] = $urandom();
      end
      rx_event.conn = any_conn();
      rx_event.inc = any_inc(rx_event.conn);
      rx_event.hit = ($urandom_range(99) < 85);
      rx_event.seg.slot = slot_r;
      verdict_valid <= 1'b1;
      verdict_slot <= slot_r;
      verdict_ok <= ($urandom_range(99) < 85);

      if (!tmr_held_r) begin
        tmr_valid <= ($urandom_range(99) < 25);
        tmr_event <= {$urandom(), $urandom()};
        conn = any_conn();
        tmr_event.conn <= conn;
        tmr_event.inc  <= any_inc(conn);
      end
      if (!tx_held_r) begin
        tx_valid <= ($urandom_range(99) < 40);
        tx_event <= {$urandom(), $urandom(), $urandom(), $urandom()};
        conn = any_conn();
        tx_event.conn <= conn;
        tx_event.inc  <= any_inc(conn);
      end
      if (!host_held_r) begin
        host_valid <= ($urandom_range(99) < 30);
        for (int i = 0; i < $bits(host_event_t); i += 32) begin
          host_event[i+:32] <= $urandom();
        end
        host_event.op <= any_op();
        conn = any_conn();
        host_event.conn  <= conn;
        host_event.inc   <= any_inc(conn);
        host_event.alloc <= ($urandom_range(99) < 10);
      end
      queues_ok <= ($urandom_range(99) < 90);
      seg_space_ok <= ($urandom_range(99) < 70);

      tmpl_we <= u_formal.w_conn_r && (u_formal.w_alloc_r || ($urandom_range(99) < 50));
      rxs_we <= u_formal.w_conn_r && (u_formal.w_alloc_r || ($urandom_range(99) < 70));
      cong_we <= u_formal.w_conn_r && (u_formal.w_alloc_r || ($urandom_range(99) < 50));
      txs_we <= u_formal.w_conn_r && (u_formal.w_alloc_r || ($urandom_range(99) < 70));
    end
    check_reach();
    $display("TEST PASSED");
    $finish;
  end

  // Reach of the checks
  int compared = 0;
  int forwarded[3] = '{0, 0, 0};
  int squashed = 0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      compared <= compared + int'(u_formal.x1_conn && u_formal.rxs_known_r[u_formal.x1_addr]);
      for (int k = 0; k < 3; k++) begin
        forwarded[k] <= forwarded[k] + int'(u_formal.x1_conn && u_formal.commit_hist_r[k] &&
                                            (u_formal.commit_addr_r[k] == u_formal.x1_addr));
      end
      squashed <= squashed + int'(u_formal.w_conn_r && u_formal.w_squash);
    end
  end

  task automatic check_reach();
    $display("%0d compared events, %0d/%0d/%0d forwarded from W, WB1, WB2, %0d squashed", compared,
             forwarded[0], forwarded[1], forwarded[2], squashed);
    if (compared < 1000 || forwarded[0] < 100 || forwarded[1] < 100 || forwarded[2] < 100 ||
        squashed < 100) begin
      $fatal(1, "weak stimulus");
    end
  endtask

endmodule

// Transmit scheduler
//
// A per-connection table in RAM follows the send limit, queued data, next
// sequence, retransmission work and pending control bits from the scheduler
// messages. Messages and list pops share one read-modify-write pipeline
// (S0 read, S1 update, S2 decide and write), so every decision sees the newest
// entry. Connections wait in RAM lists, control first, and data is served by
// deficit round robin with one grant in flight per connection. The data lists
// hold this round and the next. A connection with deficit left goes back into
// the running round when its grant comes back, and the next round starts only
// when no connection of the running one is waiting or in flight.
module bmj_tx_sched
  import bmj_pkg::*;
#(
    parameter int N_CONN = 8192,
    parameter int QUANTUM_BYTES = 1514
) (
    input logic i_clk,
    input logic i_rst_n,
    output logic o_init_done,
    input cfg_t i_cfg,
    input logic [63:0] i_time_ns,
    input logic i_rx_msg_valid,
    input sched_msg_t i_rx_msg,
    input logic i_tx_msg_valid,
    input sched_msg_t i_tx_msg,
    input logic i_build_msg_valid,
    input sched_msg_t i_build_msg,
    output logic o_space_ok,
    output logic o_grant_valid,
    input logic i_grant_ready,
    output grant_t o_grant,
    input logic i_barrier_valid,
    input barrier_req_t i_barrier,
    output logic o_barrier_ack
);

  localparam int ID_W = width_of(N_CONN);
  localparam int DEFICIT_W = 18;
  localparam int CHARGE_W = 16;
  localparam int W_DEPTH = 32;
  localparam int BUILD_DEPTH = 16;
  localparam int GRANT_DEPTH = 4;
  localparam int W_COUNT_W = $clog2(W_DEPTH + 1);
  localparam int BUILD_COUNT_W = $clog2(BUILD_DEPTH + 1);
  localparam int GRANT_COUNT_W = $clog2(GRANT_DEPTH + 1);
  localparam int POP_SHARE = 3;
  localparam int DUPACK_MAX = 7;

  typedef struct packed {
    logic valid;
    inc_t inc;
    seq_t snd_limit;
    seq_t snd_nxt;
    seq_t queued_end;
    logic [EPOCH_W-1:0] epoch;
    logic rtx_pending;
    logic blocked;
    logic in_flight;
    logic flight_data;
    logic flight_round;
    ctrl_bits_t ctrl;
    logic [DEFICIT_W-1:0] deficit;
    logic in_ctrl_list;
    logic in_data_list;
    logic pace_en;
    logic [23:0] pace_ps_per_byte;
  } entry_t;

  localparam int ENTRY_W = $bits(entry_t);

  typedef enum logic [2:0] {
    OP_NONE = 3'd0,
    OP_MSG = 3'd1,
    OP_POP_CTRL = 3'd2,
    OP_POP_DATA = 3'd3,
    OP_BARRIER = 3'd4
  } op_e;

  typedef enum logic [1:0] {
    SRC_RX = 2'd0,
    SRC_TX = 2'd1,
    SRC_BUILD = 2'd2
  } src_e;

  // Messages of one W cycle stay together so the receive part of an event is
  // applied before its transmit part
  typedef struct packed {
    logic rx_valid;
    sched_msg_t rx;
    logic tx_valid;
    sched_msg_t tx;
  } w_pair_t;

  localparam int W_PAIR_W = $bits(w_pair_t);
  localparam int MSG_W = $bits(sched_msg_t);
  localparam int GRANT_W = $bits(grant_t);

  // Initialization sweep
  logic init_active_r;
  logic [ID_W-1:0] init_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_active_r <= 1'b1;
      init_idx_r <= '0;
    end else if (init_active_r) begin
      init_idx_r <= init_idx_r + 1'b1;
      if (int'(init_idx_r) == N_CONN - 1) begin
        init_active_r <= 1'b0;
      end
    end
  end

  assign o_init_done = !init_active_r;

  // Input queues
  w_pair_t w_in;
  w_pair_t w_head;
  logic w_in_valid;
  logic w_in_ready;
  logic w_head_valid;
  logic w_pop;
  logic [W_COUNT_W-1:0] w_count;
  logic [W_PAIR_W-1:0] w_head_bits;
  sched_msg_t build_head;
  logic [MSG_W-1:0] build_head_bits;
  logic build_in_ready;
  logic build_head_valid;
  logic build_pop;
  logic [BUILD_COUNT_W-1:0] build_count;

  assign w_in.rx_valid = i_rx_msg_valid;
  assign w_in.rx = i_rx_msg;
  assign w_in.tx_valid = i_tx_msg_valid;
  assign w_in.tx = i_tx_msg;
  assign w_in_valid = i_rx_msg_valid || i_tx_msg_valid;
  assign w_head = w_pair_t'(w_head_bits);
  assign build_head = sched_msg_t'(build_head_bits);

  bmj_fifo #(
      .WIDTH(W_PAIR_W),
      .DEPTH(W_DEPTH)
  ) u_w_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(w_in_valid),
      .o_ready(w_in_ready),
      .i_data (w_in),
      .o_valid(w_head_valid),
      .i_ready(w_pop),
      .o_data (w_head_bits),
      .o_count(w_count)
  );

  bmj_fifo #(
      .WIDTH(MSG_W),
      .DEPTH(BUILD_DEPTH)
  ) u_build_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_build_msg_valid),
      .o_ready(build_in_ready),
      .i_data (i_build_msg),
      .o_valid(build_head_valid),
      .i_ready(build_pop),
      .o_data (build_head_bits),
      .o_count(build_count)
  );

  // Every event in the context pipeline may still leave one pair of messages
  assign o_space_ok = (int'(w_count) <= W_DEPTH - CTX_STAGES - 1) && !init_active_r;

  // Barrier capture
  logic barrier_seen_r;
  logic barrier_pending_r;
  barrier_req_t barrier_r;
  logic barrier_issue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      barrier_seen_r <= 1'b0;
      barrier_pending_r <= 1'b0;
      barrier_r <= '0;
    end else begin
      if (!i_barrier_valid) begin
        barrier_seen_r <= 1'b0;
      end else if (!barrier_seen_r && !barrier_pending_r) begin
        barrier_seen_r <= 1'b1;
        barrier_pending_r <= 1'b1;
        barrier_r <= i_barrier;
      end
      if (barrier_issue) begin
        barrier_pending_r <= 1'b0;
      end
    end
  end

  // Connection lists
  logic ctrl_push;
  logic data_push;
  logic data_push_next;
  logic [ID_W-1:0] s2_conn_r;
  logic ctrl_head_valid;
  logic [ID_W-1:0] ctrl_head_id;
  logic ctrl_pop;
  logic round_r;
  logic [1:0] round_push;
  logic [1:0] round_head_valid;
  logic [1:0][ID_W-1:0] round_head_id;
  logic [1:0] round_pop;
  logic [1:0] round_empty;
  logic data_pop_pending;
  logic s1_valid_r;
  op_e s1_op_r;
  logic s2_valid_r;
  op_e s2_op_r;
  logic ctrl_empty;
  logic data_head_valid;
  logic [ID_W-1:0] data_head_id;
  logic data_from_next;
  logic data_pop;

  bmj_tx_sched_list #(
      .N_CONN(N_CONN)
  ) u_ctrl_list (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(ctrl_push),
      .i_push_id   (s2_conn_r),
      .o_head_valid(ctrl_head_valid),
      .i_pop       (ctrl_pop),
      .o_head_id   (ctrl_head_id),
      .o_empty     (ctrl_empty)
  );

  for (genvar r = 0; r < 2; r++) begin : g_round
    bmj_tx_sched_list #(
        .N_CONN(N_CONN)
    ) u_data_list (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(round_push[r]),
        .i_push_id   (s2_conn_r),
        .o_head_valid(round_head_valid[r]),
        .i_pop       (round_pop[r]),
        .o_head_id   (round_head_id[r]),
        .o_empty     (round_empty[r])
    );
  end

  logic [1:0][ID_W:0] round_flight_r;

  assign data_from_next = !round_head_valid[round_r];
  // A pop still in S1 or S2 may yet become a grant of the running round
  assign data_pop_pending = (s1_valid_r && s1_op_r == OP_POP_DATA) ||
      (s2_valid_r && s2_op_r == OP_POP_DATA);
  assign data_head_valid = round_head_valid[round_r] ||
      (round_head_valid[!round_r] && round_empty[round_r] && !data_pop_pending &&
       (round_flight_r[round_r] == '0));
  assign data_head_id = data_from_next ? round_head_id[!round_r] : round_head_id[round_r];

  always_comb begin
    round_pop = '0;
    round_pop[data_from_next?!round_r : round_r] = data_pop;
    round_push = '0;
    round_push[data_push_next?!round_r : round_r] = data_push;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      round_r <= 1'b0;
    end else if (data_pop && data_from_next) begin
      round_r <= !round_r;
    end
  end

  // S0: pick one operation
  logic [GRANT_COUNT_W-1:0] grant_count;
  logic grant_push;
  grant_t grant_nxt;
  logic grant_in_ready;
  logic pop_possible;
  logic msg_possible;
  logic pop_turn;
  logic [1:0] pop_wait_r;
  logic w_half_r;
  logic take_w;
  logic take_build;
  logic take_pop;
  op_e s0_op;
  src_e s0_src;
  sched_msg_t s0_msg;
  logic [ID_W-1:0] s0_conn;
  int pops_in_flight;

  assign pops_in_flight = int'(s1_valid_r && (s1_op_r == OP_POP_CTRL || s1_op_r == OP_POP_DATA)) +
      int'(s2_valid_r && (s2_op_r == OP_POP_CTRL || s2_op_r == OP_POP_DATA));
  assign pop_possible = (ctrl_head_valid || data_head_valid) &&
      (int'(grant_count) + pops_in_flight < GRANT_DEPTH);
  assign msg_possible = w_head_valid || build_head_valid;
  assign pop_turn = pop_possible && (!msg_possible || int'(pop_wait_r) == POP_SHARE);

  always_comb begin
    take_w = 1'b0;
    take_build = 1'b0;
    take_pop = 1'b0;
    barrier_issue = 1'b0;
    if (init_active_r) begin
      take_w = 1'b0;
    end else if (barrier_pending_r) begin
      barrier_issue = 1'b1;
    end else if (pop_turn) begin
      take_pop = 1'b1;
    end else if (w_head_valid) begin
      take_w = 1'b1;
    end else if (build_head_valid) begin
      take_build = 1'b1;
    end
  end

  // The W queue goes first, so a SM_QUEUED never overtakes the SM_INIT that
  // entered before it. A pair with both messages takes two operations, receive part first
  assign w_pop = take_w && (w_half_r || !(w_head.rx_valid && w_head.tx_valid));
  assign build_pop = take_build;
  assign ctrl_pop = take_pop && ctrl_head_valid;
  assign data_pop = take_pop && !ctrl_head_valid;

  always_comb begin
    s0_op   = OP_NONE;
    s0_src  = SRC_RX;
    s0_msg  = '0;
    s0_conn = '0;
    if (barrier_issue) begin
      s0_op = OP_BARRIER;
      s0_msg.inc = barrier_r.inc;
      s0_conn = ID_W'(barrier_r.conn);
    end else if (ctrl_pop) begin
      s0_op   = OP_POP_CTRL;
      s0_conn = ctrl_head_id;
    end else if (data_pop) begin
      s0_op   = OP_POP_DATA;
      s0_conn = data_head_id;
    end else if (take_w) begin
      s0_op = OP_MSG;
      if (w_head.rx_valid && !w_half_r) begin
        s0_src = SRC_RX;
        s0_msg = w_head.rx;
      end else begin
        s0_src = SRC_TX;
        s0_msg = w_head.tx;
      end
      s0_conn = ID_W'(s0_msg.conn);
    end else if (take_build) begin
      s0_op   = OP_MSG;
      s0_src  = SRC_BUILD;
      s0_msg  = build_head;
      s0_conn = ID_W'(build_head.conn);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pop_wait_r <= '0;
      w_half_r   <= 1'b0;
    end else begin
      if (take_pop || !pop_possible) begin
        pop_wait_r <= '0;
      end else if (int'(pop_wait_r) < POP_SHARE) begin
        pop_wait_r <= pop_wait_r + 1'b1;
      end
      if (take_w) begin
        w_half_r <= !w_pop;
      end
    end
  end

  // Table
  entry_t s1_entry_rd;
  logic [ENTRY_W-1:0] table_rd_bits;
  logic table_wr_en;
  logic [ID_W-1:0] table_wr_addr;
  entry_t table_wr_data;
  entry_t s2_write;

  assign s1_entry_rd = entry_t'(table_rd_bits);

  always_comb begin
    if (init_active_r) begin
      table_wr_en   = 1'b1;
      table_wr_addr = init_idx_r;
      table_wr_data = '0;
    end else begin
      table_wr_en   = s2_valid_r;
      table_wr_addr = s2_conn_r;
      table_wr_data = s2_write;
    end
  end

  bmj_ram_1r1w #(
      .WIDTH  (ENTRY_W),
      .DEPTH  (N_CONN),
      .OUT_REG(0)
  ) u_table (
      .i_clk    (i_clk),
      .i_wr_en  (table_wr_en),
      .i_wr_addr(table_wr_addr),
      .i_wr_data(table_wr_data),
      .i_rd_en  (s0_op != OP_NONE),
      .i_rd_addr(s0_conn),
      .o_rd_data(table_rd_bits)
  );

  // S1: forward and apply the message
  src_e s1_src_r;
  sched_msg_t s1_msg_r;
  logic [ID_W-1:0] s1_conn_r;
  logic s3_valid_r;
  logic [ID_W-1:0] s3_conn_r;
  entry_t s3_entry_r;
  entry_t s1_cur;
  entry_t s1_new;
  logic [CHARGE_W-1:0] s1_charge;
  seq_t s1_advance;
  logic s1_live;
  logic s1_feedback;
  logic s1_changed;
  logic s1_flight_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_op_r <= OP_NONE;
    end else begin
      s1_valid_r <= (s0_op != OP_NONE);
      s1_op_r <= s0_op;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_src_r  <= s0_src;
    s1_msg_r  <= s0_msg;
    s1_conn_r <= s0_conn;
  end

  always_comb begin
    s1_cur = s1_entry_rd;
    if (s2_valid_r && s2_conn_r == s1_conn_r) begin
      s1_cur = s2_write;
    end else if (s3_valid_r && s3_conn_r == s1_conn_r) begin
      s1_cur = s3_entry_r;
    end
  end

  assign s1_live = s1_cur.valid && (s1_cur.inc == s1_msg_r.inc);
  assign s1_feedback = (s1_src_r == SRC_TX) &&
      (s1_msg_r.op == SM_LIMIT || s1_msg_r.op == SM_INELIGIBLE);
  assign s1_advance = s1_msg_r.snd_nxt - s1_cur.snd_nxt;

  // A data grant is charged what it advanced snd_nxt. One that moved nothing
  // and was not reported ineligible was a retransmission and pays a quantum.
  always_comb begin
    s1_charge = '0;
    if (s1_op_r == OP_MSG && s1_live && s1_feedback && s1_cur.in_flight && s1_cur.flight_data) begin
      if (!s1_advance[31] && s1_advance != '0) begin
        s1_charge = (s1_advance[31:CHARGE_W] != '0) ? '1 : s1_advance[CHARGE_W-1:0];
      end else if (s1_msg_r.op == SM_LIMIT) begin
        s1_charge = CHARGE_W'(QUANTUM_BYTES);
      end
    end
  end

  always_comb begin
    s1_new = s1_cur;
    s1_changed = 1'b0;
    if (s1_op_r == OP_BARRIER) begin
      if (s1_cur.inc == s1_msg_r.inc) begin
        s1_new.valid = 1'b0;
        s1_new.ctrl = '0;
        s1_new.rtx_pending = 1'b0;
        s1_new.in_flight = 1'b0;
      end
    end else if (s1_op_r == OP_MSG) begin
      if (s1_msg_r.op == SM_INIT) begin
        // List membership survives a new incarnation, because the old ID may
        // still sit in a list
        s1_new = '0;
        s1_new.valid = 1'b1;
        s1_new.inc = s1_msg_r.inc;
        s1_new.snd_limit = s1_msg_r.snd_limit;
        s1_new.snd_nxt = s1_msg_r.snd_nxt;
        s1_new.queued_end = s1_msg_r.queued_end;
        s1_new.epoch = s1_msg_r.epoch;
        s1_new.pace_en = s1_msg_r.pace_en;
        s1_new.pace_ps_per_byte = s1_msg_r.pace_ps_per_byte;
        s1_new.in_ctrl_list = s1_cur.in_ctrl_list;
        s1_new.in_data_list = s1_cur.in_data_list;
      end else if (s1_live) begin
        unique case (s1_msg_r.op)
          SM_LIMIT: begin
            s1_new.snd_limit = s1_msg_r.snd_limit;
            s1_changed = (s1_msg_r.snd_limit != s1_cur.snd_limit);
          end
          SM_QUEUED: begin
            if (seq_lt(s1_cur.queued_end, s1_msg_r.queued_end)) begin
              s1_new.queued_end = s1_msg_r.queued_end;
              s1_changed = 1'b1;
            end
          end
          SM_CTRL: begin
            s1_new.ctrl.ack = s1_cur.ctrl.ack || s1_msg_r.ctrl.ack;
            s1_new.ctrl.wnd_update = s1_cur.ctrl.wnd_update || s1_msg_r.ctrl.wnd_update;
            s1_new.ctrl.probe = s1_cur.ctrl.probe || s1_msg_r.ctrl.probe;
            s1_new.ctrl.rst = s1_cur.ctrl.rst || s1_msg_r.ctrl.rst;
            s1_new.ctrl.syn = s1_cur.ctrl.syn || s1_msg_r.ctrl.syn;
            if (int'(s1_cur.ctrl.dupacks) + int'(s1_msg_r.ctrl.dupacks) > DUPACK_MAX) begin
              s1_new.ctrl.dupacks = 3'(DUPACK_MAX);
            end else begin
              s1_new.ctrl.dupacks = s1_cur.ctrl.dupacks + s1_msg_r.ctrl.dupacks;
            end
          end
          SM_INELIGIBLE: begin
            if (s1_msg_r.queued_end == s1_cur.queued_end &&
                s1_msg_r.snd_limit == s1_cur.snd_limit && s1_msg_r.epoch == s1_cur.epoch) begin
              s1_new.blocked = 1'b1;
              s1_new.rtx_pending = 1'b0;
            end
          end
          SM_RTX: begin
            s1_new.epoch = s1_msg_r.epoch;
            s1_new.rtx_pending = 1'b1;
            s1_changed = 1'b1;
          end
          SM_RELEASE: begin
            s1_new.valid = 1'b0;
            s1_new.ctrl = '0;
            s1_new.rtx_pending = 1'b0;
            s1_new.in_flight = 1'b0;
          end
          default: begin
          end
        endcase

        // Transmit feedback with the next sequence and the control bits it built
        if (s1_feedback) begin
          if (!s1_advance[31]) begin
            s1_new.snd_nxt = s1_msg_r.snd_nxt;
          end
          s1_new.in_flight = 1'b0;
          s1_new.ctrl.ack = s1_cur.ctrl.ack && !s1_msg_r.ctrl.ack;
          s1_new.ctrl.wnd_update = s1_cur.ctrl.wnd_update && !s1_msg_r.ctrl.wnd_update;
          s1_new.ctrl.probe = s1_cur.ctrl.probe && !s1_msg_r.ctrl.probe;
          s1_new.ctrl.rst = s1_cur.ctrl.rst && !s1_msg_r.ctrl.rst;
          s1_new.ctrl.syn = s1_cur.ctrl.syn && !s1_msg_r.ctrl.syn;
          if (s1_cur.ctrl.dupacks > s1_msg_r.ctrl.dupacks) begin
            s1_new.ctrl.dupacks = s1_cur.ctrl.dupacks - s1_msg_r.ctrl.dupacks;
          end else begin
            s1_new.ctrl.dupacks = '0;
          end
        end
        if (s1_changed) begin
          s1_new.blocked = 1'b0;
        end
      end
    end
  end

  assign s1_flight_end = (s1_op_r == OP_MSG || s1_op_r == OP_BARRIER) && s1_cur.in_flight &&
      s1_cur.flight_data && !s1_new.in_flight;

  // S2: eligibility, list moves and grants
  entry_t s2_entry_r;
  logic [CHARGE_W-1:0] s2_charge_r;
  logic s2_data_avail;
  logic s2_data_elig;
  logic s2_ctrl_pend;
  logic s2_grant_ctrl;
  logic s2_grant_data;
  logic [DEFICIT_W-1:0] s2_deficit;
  logic s2_credit;
  logic s2_flight_end_r;
  logic s2_flight_round_r;
  logic [DEFICIT_W-1:0] s2_deficit_refill;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_op_r <= OP_NONE;
    end else begin
      s2_valid_r <= s1_valid_r;
      s2_op_r <= s1_op_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_conn_r <= s1_conn_r;
    s2_entry_r <= s1_new;
    s2_charge_r <= s1_charge;
    s2_flight_round_r <= s1_cur.flight_round;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_flight_end_r <= 1'b0;
    end else begin
      s2_flight_end_r <= s1_valid_r && s1_flight_end;
    end
  end

  assign s2_data_avail = seq_lt(
      s2_entry_r.snd_nxt, s2_entry_r.queued_end
  ) && seq_lt(
      s2_entry_r.snd_nxt, s2_entry_r.snd_limit
  );
  assign s2_data_elig = s2_entry_r.valid && !s2_entry_r.blocked &&
      (s2_data_avail || s2_entry_r.rtx_pending);
  assign s2_ctrl_pend = s2_entry_r.valid && (s2_entry_r.ctrl != '0);
  assign s2_grant_ctrl = s2_valid_r && (s2_op_r == OP_POP_CTRL) && s2_ctrl_pend &&
      !s2_entry_r.in_flight;
  assign s2_grant_data = s2_valid_r && (s2_op_r == OP_POP_DATA) && s2_data_elig &&
      !s2_entry_r.in_flight && s2_credit;

  // Deficits are two's complement, and credit means above zero
  assign s2_credit = !s2_entry_r.deficit[DEFICIT_W-1] && (s2_entry_r.deficit != '0);

  // Charge and refill are added in parallel, and pops carry no charge
  assign s2_deficit = s2_entry_r.deficit - DEFICIT_W'(s2_charge_r);
  assign s2_deficit_refill = s2_entry_r.deficit - DEFICIT_W'(s2_charge_r) +
      DEFICIT_W'(QUANTUM_BYTES);

  always_comb begin
    s2_write = s2_entry_r;
    data_push_next = 1'b0;
    s2_write.deficit = s2_deficit;
    if (s2_op_r == OP_POP_CTRL) begin
      s2_write.in_ctrl_list = 1'b0;
    end
    if (s2_op_r == OP_POP_DATA) begin
      s2_write.in_data_list = 1'b0;
      if (!s2_data_elig && s2_credit) begin
        s2_write.deficit = '0;
      end
    end
    if (s2_grant_ctrl || s2_grant_data) begin
      s2_write.in_flight = 1'b1;
      s2_write.flight_data = s2_grant_data;
      s2_write.flight_round = round_r;
    end
    if (s2_valid_r && s2_ctrl_pend && !s2_write.in_ctrl_list && !s2_write.in_flight) begin
      s2_write.in_ctrl_list = 1'b1;
    end

    // A connection that spent its quantum waits for the next round with a refill
    if (s2_valid_r && s2_data_elig && !s2_write.in_data_list && !s2_write.in_flight) begin
      s2_write.in_data_list = 1'b1;
      if (s2_deficit[DEFICIT_W-1] || s2_deficit == '0) begin
        s2_write.deficit = s2_deficit_refill;
        data_push_next   = 1'b1;
      end
    end
  end

  // A popped connection has left its list, so putting it back is a push
  assign ctrl_push = s2_valid_r && s2_write.in_ctrl_list &&
      (!s2_entry_r.in_ctrl_list || s2_op_r == OP_POP_CTRL);
  assign data_push = s2_valid_r && s2_write.in_data_list &&
      (!s2_entry_r.in_data_list || s2_op_r == OP_POP_DATA);

  // Data grants in flight per round
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      round_flight_r <= '0;
    end else begin
      if (s2_grant_data) begin
        round_flight_r[round_r] <= round_flight_r[round_r] + 1'b1;
      end
      if (s2_flight_end_r) begin
        round_flight_r[s2_flight_round_r] <= round_flight_r[s2_flight_round_r] - 1'b1;
      end
    end
  end

  // The barrier pulse follows the write that dropped the connection
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
      o_barrier_ack <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
      o_barrier_ack <= s2_valid_r && (s2_op_r == OP_BARRIER);
    end
  end

  always_ff @(posedge i_clk) begin
    s3_conn_r  <= s2_conn_r;
    s3_entry_r <= s2_write;
  end

  // Grants
  always_comb begin
    grant_nxt = '0;
    grant_nxt.conn = conn_id_t'(s2_conn_r);
    grant_nxt.inc = s2_entry_r.inc;
    grant_nxt.kind = s2_grant_ctrl ? GRANT_CTRL : GRANT_DATA;
    grant_nxt.ctrl = s2_grant_ctrl ? s2_entry_r.ctrl : '0;
  end

  assign grant_push = s2_grant_ctrl || s2_grant_data;

  logic [GRANT_W-1:0] grant_out_bits;

  bmj_fifo #(
      .WIDTH(GRANT_W),
      .DEPTH(GRANT_DEPTH)
  ) u_grant_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(grant_push),
      .o_ready(grant_in_ready),
      .i_data (grant_nxt),
      .o_valid(o_grant_valid),
      .i_ready(i_grant_ready),
      .o_data (grant_out_bits),
      .o_count(grant_count)
  );

  assign o_grant = grant_t'(grant_out_bits);

  // Pacing inputs are kept in the table but the calendar is not built yet
  logic unused_inputs;
  assign unused_inputs = ^{i_cfg, i_time_ns};

  // Checks
`ifndef SYNTHESIS
  a_ctrl_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctrl_head_valid |-> !ctrl_empty);
  a_flight_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_flight_end_r |-> (round_flight_r[s2_flight_round_r] != '0));
  a_w_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_in_valid |-> w_in_ready);
  a_build_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_build_msg_valid |-> (build_in_ready && int'(build_count) < BUILD_DEPTH));
  a_grant_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_push |-> grant_in_ready);
  a_pair_same_conn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rx_msg_valid && i_tx_msg_valid) |-> (i_rx_msg.conn == i_tx_msg.conn));
  a_grant_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_grant_valid && !i_grant_ready) |=> (o_grant_valid && $stable(
      o_grant
  )));
  a_one_grant_per_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(s2_grant_ctrl && s2_grant_data));
  a_no_ops_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_active_r |-> !s1_valid_r);
  a_barrier_ack_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_barrier_ack |=> !o_barrier_ack);
`endif

endmodule

// Transmit scheduler
//
// A per-connection table in RAM follows the send limit, queued data, next
// sequence, retransmission work, pending control bits and pacing state from the
// scheduler messages. Messages, list pops and calendar releases share one
// read-modify-write pipeline (S0 read, S1 update, S2 decide and write), so every
// decision sees the newest entry. Transmit feedback spends an extra stage (S1b)
// on its pacing step, and the slot behind it is left empty. Control goes first and data is served by
// deficit round robin, while a paced connection first waits in the calendar
// until its ideal departure is a lead away. Every grant books wire time.
module bmj_tx_sched
  import bmj_pkg::*;
  import bmj_tx_sched_pkg::*;
#(
    parameter  int DATA_W = 256,
    parameter  int N_CONN = 8192,
    parameter  int QUANTUM_BYTES = 1514,
    parameter  int CAL_SLOTS = 2048,
    localparam int USED_W = $clog2(3 * N_CONN + 1)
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
    output logic o_next_resv_valid,
    output logic [39:0] o_next_resv_ns,
    output logic o_after_resv_valid,
    output logic [39:0] o_after_resv_ns,
    output logic o_prot_resv_valid,
    output logic [39:0] o_prot_resv_ns,
    output logic o_ctrl_raw_resv_valid,
    output logic [39:0] o_ctrl_raw_resv_ns,
    input logic i_started_valid,
    input logic [39:0] i_started_ns,
    input logic i_kind_valid = 1'b0,
    input logic i_kind_ctrl = 1'b0,
    input logic [39:0] i_kind_ns = '0,
    input logic i_lane_wire_valid,
    input logic [15:0] i_lane_wire_len,
    input logic i_raw_book_valid,
    input logic [15:0] i_raw_book_len,
    output logic o_raw_book_ready,
    output logic [39:0] o_raw_book_depart_ns,
    input logic i_barrier_valid,
    input barrier_req_t i_barrier,
    output logic o_barrier_ack,
    output logic [USED_W-1:0] o_used,
    output logic o_starve_event
);

  localparam int ID_W = width_of(N_CONN);
  localparam int GRANT_DEPTH = 4;
  localparam int GRANT_COUNT_W = $clog2(GRANT_DEPTH + 1);
  localparam int CAL_EARLY_NS = 128;
  // An idle connection's ideal departure lies at most one step (1,538 bytes at
  // the slowest rate of 16.8 us per byte, about 26 ms) past now plus the lead.
  // One that reads 2^26 ns ahead or more was left idle long enough for the
  // 40-bit difference to wrap, and is raised like one in the past.
  localparam int IDLE_AHEAD_MAX_NS = 1 << 26;
  localparam int ENTRY_W = $bits(entry_t);
  localparam int PACED_EXTRA_NS = pace_paced_extra_ns(DATA_W);

  // Time, and the leads of unpaced and paced bookings. PACE_LEAD is taken
  // into registers of its own first, so the sums with the time start from
  // flops, and a write to it applies a cycle later.
  pace_ns_t now_r;
  pace_ns_t now_lead_r;
  pace_ns_t now_paced_r;
  pace_ns_t credit_floor_r;
  pace_ns_t lead_r;
  pace_ns_t paced_lead_r;

  always_ff @(posedge i_clk) begin
    lead_r <= PACE_NS_W'(i_cfg.pace_lead_ns);
    paced_lead_r <= PACE_NS_W'(i_cfg.pace_lead_ns) + PACE_NS_W'(PACED_EXTRA_NS);
  end

  always_ff @(posedge i_clk) begin
    now_r <= i_time_ns[PACE_NS_W-1:0];
    now_lead_r <= i_time_ns[PACE_NS_W-1:0] + lead_r;
    now_paced_r <= i_time_ns[PACE_NS_W-1:0] + paced_lead_r;
    credit_floor_r <= now_paced_r - PACE_NS_W'(pace_credit_ns(DATA_W));
  end

  // Front end
  logic init_active;
  logic [ID_W-1:0] init_idx;
  logic ctrl_head_valid;
  logic [ID_W-1:0] ctrl_head_id;
  logic data_head_valid;
  logic [ID_W-1:0] data_head_id;
  logic data_waiting;
  logic cal_head_valid;
  logic [ID_W-1:0] cal_head_id;
  logic resv_open;
  logic [$clog2(PACE_GRANT_DEPTH+1)-1:0] paced_grant_count;
  logic paced_head_valid;
  logic [ID_W-1:0] paced_head_id;
  logic paced_pop;
  logic paced_push;
  logic [GRANT_COUNT_W-1:0] grant_count;
  logic [1:0] pops_in_flight;
  logic ctrl_pop;
  logic s1_feedback;
  logic data_pop;
  logic cal_pop;
  op_e s0_op;
  src_e s0_src;
  sched_msg_t s0_msg;
  logic [ID_W-1:0] s0_conn;
  logic s1_valid_r;
  op_e s1_op_r;
  logic s2_valid_r;
  op_e s2_op_r;

  assign pops_in_flight = 2'(int'(s1_valid_r && (s1_op_r == OP_POP_CTRL || s1_op_r == OP_POP_DATA ||
                                                s1_op_r == OP_POP_PACED)) +
      int'(s2_valid_r && (s2_op_r == OP_POP_CTRL || s2_op_r == OP_POP_DATA || s2_op_r == OP_POP_PACED)));

  bmj_tx_sched_front #(
      .N_CONN     (N_CONN),
      .GRANT_DEPTH(GRANT_DEPTH)
  ) u_front (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .o_init_active    (init_active),
      .o_init_idx       (init_idx),
      .i_rx_msg_valid   (i_rx_msg_valid),
      .i_rx_msg         (i_rx_msg),
      .i_tx_msg_valid   (i_tx_msg_valid),
      .i_tx_msg         (i_tx_msg),
      .i_build_msg_valid(i_build_msg_valid),
      .i_build_msg      (i_build_msg),
      .o_space_ok       (o_space_ok),
      .i_barrier_valid  (i_barrier_valid),
      .i_barrier        (i_barrier),
      .i_ctrl_head_valid(ctrl_head_valid),
      .i_ctrl_head_id   (ctrl_head_id),
      .i_data_head_valid(data_head_valid),
      .i_data_head_id   (data_head_id),
      .i_paced_head_valid(paced_head_valid),
      .i_paced_head_id  (paced_head_id),
      .i_cal_head_valid (cal_head_valid),
      .i_cal_head_id    (cal_head_id),
      .i_hold           (s1_feedback),
      .i_resv_open      (resv_open && pops_in_flight == '0),
      .i_paced_grant_count(paced_grant_count),
      .i_grant_count    (grant_count),
      .i_pops_in_flight (pops_in_flight),
      .o_ctrl_pop       (ctrl_pop),
      .o_data_pop       (data_pop),
      .o_paced_pop      (paced_pop),
      .o_cal_pop        (cal_pop),
      .o_op             (s0_op),
      .o_src            (s0_src),
      .o_msg            (s0_msg),
      .o_conn           (s0_conn)
  );

  assign o_init_done = !init_active;

  // Connection lists
  logic ctrl_push;
  logic data_push;
  logic data_push_next;
  logic [ID_W-1:0] s2_conn_r;
  logic round_r;
  logic data_pop_pending;
  logic s2_grant_data;
  logic s2_paced;
  logic s2_flight_end_r;
  logic s2_flight_round_r;

  // A pop still in S1 or S2 may yet become a grant of the running round. Paced
  // grants belong to no round.
  assign data_pop_pending = (s1_valid_r && s1_op_r == OP_POP_DATA) ||
      (s2_valid_r && s2_op_r == OP_POP_DATA);

  bmj_tx_sched_round #(
      .N_CONN(N_CONN)
  ) u_round (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_push_id         (s2_conn_r),
      .i_ctrl_push       (ctrl_push),
      .i_paced_push      (paced_push),
      .i_data_push       (data_push),
      .i_data_push_next  (data_push_next),
      .i_ctrl_pop        (ctrl_pop),
      .i_paced_pop       (paced_pop),
      .i_data_pop        (data_pop),
      .i_data_pop_pending(data_pop_pending),
      .i_grant_data      (s2_grant_data && !s2_paced),
      .i_flight_end      (s2_flight_end_r),
      .i_flight_round    (s2_flight_round_r),
      .o_ctrl_head_valid (ctrl_head_valid),
      .o_ctrl_head_id    (ctrl_head_id),
      .o_paced_head_valid(paced_head_valid),
      .o_paced_head_id   (paced_head_id),
      .o_data_head_valid (data_head_valid),
      .o_data_head_id    (data_head_id),
      .o_data_waiting    (data_waiting),
      .o_round           (round_r)
  );

  // Calendar
  logic cal_insert;
  pace_t cal_ideal;

  bmj_tx_sched_cal #(
      .N_CONN(N_CONN),
      .SLOTS (CAL_SLOTS)
  ) u_cal (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_walk_ns     (now_paced_r),
      .i_insert_valid(cal_insert),
      .i_insert_id   (s2_conn_r),
      .i_insert_ns   (cal_ideal[PACE_T_W-1:PACE_FRAC_W]),
      .o_head_valid  (cal_head_valid),
      .o_head_id     (cal_head_id),
      .i_pop         (cal_pop)
  );

  // Table
  entry_t s1_entry_rd;
  logic [ENTRY_W-1:0] table_rd_bits;
  logic table_wr_en;
  logic [ID_W-1:0] table_wr_addr;
  entry_t table_wr_data;
  entry_t s2_write;

  assign s1_entry_rd = entry_t'(table_rd_bits);

  always_comb begin
    if (init_active) begin
      table_wr_en   = 1'b1;
      table_wr_addr = init_idx;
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
  logic [PACE_BYTES_W-1:0] s1_msg_wire_r;
  logic [ID_W-1:0] s1_conn_r;
  logic s3_valid_r;
  logic [ID_W-1:0] s3_conn_r;
  entry_t s3_entry_r;
  entry_t s1_cur;
  entry_t s1_new;
  logic [CHARGE_W-1:0] s1_charge;
  logic s1_flight_end;
  logic s1_step_valid;
  logic [PACE_BYTES_W-1:0] s1_step_bytes;
  pace_ns_t s1_pace_ahead;
  pace_ns_t s1_pace_credit;
  s1_result_t s1_result;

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
    s1_msg_wire_r <= s0_msg.seg_len + PACE_BYTES_W'(s0_msg.seg_extra);
    s1_conn_r <= s0_conn;
  end

  // Transmit feedback, which takes the S1b stage
  assign s1_feedback = s1_valid_r && (s1_op_r == OP_MSG) && (s1_src_r == SRC_TX) &&
      (s1_msg_r.op == SM_LIMIT || s1_msg_r.op == SM_INELIGIBLE);

  always_comb begin
    s1_cur = s1_entry_rd;
    if (s2_valid_r && s2_conn_r == s1_conn_r) begin
      s1_cur = s2_write;
    end else if (s3_valid_r && s3_conn_r == s1_conn_r) begin
      s1_cur = s3_entry_r;
    end
  end

  bmj_tx_sched_apply #(
      .QUANTUM_BYTES(QUANTUM_BYTES)
  ) u_apply (
      .i_op             (s1_op_r),
      .i_src            (s1_src_r),
      .i_msg            (s1_msg_r),
      .i_msg_wire       (s1_msg_wire_r),
      .i_cur            (s1_cur),
      .i_now_paced_ns   (now_paced_r),
      .i_credit_floor_ns(credit_floor_r),
      .o_new            (s1_new),
      .o_charge         (s1_charge),
      .o_step_valid     (s1_step_valid),
      .o_step_bytes     (s1_step_bytes),
      .o_flight_end     (s1_flight_end),
      .o_pace_ahead     (s1_pace_ahead),
      .o_pace_credit    (s1_pace_credit)
  );

  always_comb begin
    s1_result.entry = s1_new;
    s1_result.charge = s1_charge;
    s1_result.flight_round = s1_cur.flight_round;
    s1_result.flight_end = s1_flight_end && !s1_cur.pace_en;
    s1_result.raise = s1_pace_ahead[PACE_NS_W-1] ||
        (s1_pace_ahead >= pace_ns_t'(IDLE_AHEAD_MAX_NS));
    s1_result.cal_early = !s1_pace_ahead[PACE_NS_W-1] && (s1_pace_ahead > pace_ns_t'(CAL_EARLY_NS));
    s1_result.below_credit = s1_pace_credit[PACE_NS_W-1];
    s1_result.credit_floor = credit_floor_r;
    s1_result.step_valid = s1_step_valid;
    s1_result.step_bytes = s1_step_bytes;
  end

  // S1b: the pacing step of transmit feedback, as two 16 by 16 products that
  // S2 adds to the ideal departure. The front leaves the slot behind feedback
  // empty, so S1b and S1 never hand S2 an operation in the same cycle.
  logic s1b_valid_r;
  op_e s1b_op_r;
  logic [ID_W-1:0] s1b_conn_r;
  s1_result_t s1b_result_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1b_valid_r <= 1'b0;
    end else begin
      s1b_valid_r <= s1_feedback;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_feedback) begin
      s1b_op_r <= s1_op_r;
      s1b_conn_r <= s1_conn_r;
      s1b_result_r <= s1_result;
    end
  end

  logic s2_in_valid;
  op_e s2_in_op;
  logic [ID_W-1:0] s2_in_conn;
  s1_result_t s2_in;
  s1_result_t s1b_charged;
  logic [PACE_BYTES_W-1:0] s1b_bytes;
  logic [PACE_RATE_W-1:0] s1b_rate;

  // Only transmit feedback carries a charge, so S1b takes it from the deficit
  // and S2 decides the refill and the round of the list push from a register
  always_comb begin
    s1b_charged = s1b_result_r;
    s1b_charged.entry.deficit = s1b_result_r.entry.deficit - DEFICIT_W'(s1b_result_r.charge);
  end

  assign s2_in_valid = s1b_valid_r || (s1_valid_r && !s1_feedback);
  assign s2_in_op = s1b_valid_r ? s1b_op_r : s1_op_r;
  assign s2_in_conn = s1b_valid_r ? s1b_conn_r : s1_conn_r;
  assign s2_in = s1b_valid_r ? s1b_charged : s1_result;
  assign s1b_bytes = (s1b_valid_r && s1b_result_r.step_valid) ? s1b_result_r.step_bytes : '0;
  assign s1b_rate = s1b_result_r.entry.pace_rate;

  // S2: eligibility, list moves and grants
  entry_t s2_entry_r;
  logic s2_data_avail;
  logic s2_data_elig;
  logic s2_ctrl_pend;
  logic s2_grant_ctrl;
  logic s2_spent;
  logic s2_credit;
  logic [DEFICIT_W-1:0] s2_deficit_refill;
  logic [2*PACE_BYTES_W-1:0] s2_step_low_r;
  logic [2*PACE_BYTES_W-1:0] s2_step_high_r;
  pace_t s2_ideal_adv;
  logic s2_raise_r;
  logic s2_cal_early_r;
  logic s2_below_credit_r;
  pace_ns_t s2_credit_floor_r;
  pace_t s2_grant_ideal;
  grant_req_t grant_req;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_op_r <= OP_NONE;
    end else begin
      s2_valid_r <= s2_in_valid;
      s2_op_r <= s2_in_op;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_conn_r <= s2_in_conn;
    s2_entry_r <= s2_in.entry;
    s2_flight_round_r <= s2_in.flight_round;
    s2_step_low_r <= s1b_bytes * s1b_rate[PACE_BYTES_W-1:0];
    s2_step_high_r <= s1b_bytes * s1b_rate[PACE_RATE_W-1:PACE_BYTES_W];
    s2_raise_r <= s2_in.raise;
    s2_cal_early_r <= s2_in.cal_early;
    s2_below_credit_r <= s2_in.below_credit;
    s2_credit_floor_r <= s2_in.credit_floor;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_flight_end_r <= 1'b0;
    end else begin
      s2_flight_end_r <= s2_in_valid && s2_in.flight_end;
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
  // Released paced connections are granted at once, and deficits are for unpaced data only
  assign s2_grant_data = s2_valid_r && s2_data_elig && !s2_entry_r.in_flight &&
      ((s2_op_r == OP_POP_DATA && s2_credit) || s2_op_r == OP_POP_PACED);

  // A paced connection joins the data lists only once the calendar released it
  assign s2_paced = s2_entry_r.valid && s2_entry_r.pace_en;
  // The ideal departure advances from itself, and after an idle spell it is
  // raised to at least now plus the lead so the connection cannot burst
  assign s2_ideal_adv = s2_entry_r.pace_ideal + pace_t'(s2_step_low_r) +
      (pace_t'(s2_step_high_r) << PACE_BYTES_W);
  assign cal_ideal = (s2_entry_r.pace_idle && s2_raise_r) ? {now_paced_r, PACE_FRAC_W'(0)} :
      s2_ideal_adv;

  // A connection already due skips the calendar, whose nearest slot lies
  // four slots ahead of the walk. Due means the advanced departure lies at or
  // before now in whole nanoseconds, which holds exactly when that difference
  // or the difference less one is negative. We form both differences as one
  // sum each with the step, apart from the advanced departure, so the list
  // push waits for a single carry chain. The sums are written in different
  // orders to keep synthesis from sharing a partial sum between them.
  pace_t s2_due_ahead;
  pace_t s2_due_ahead_less;
  logic s2_due_now;

  assign s2_due_ahead = s2_entry_r.pace_ideal - {now_paced_r, PACE_FRAC_W'(0)} +
      pace_t'(s2_step_low_r) + (pace_t'(s2_step_high_r) << PACE_BYTES_W);
  assign s2_due_ahead_less = pace_t'(s2_step_low_r) + {~now_paced_r, PACE_FRAC_W'(0)} +
      s2_entry_r.pace_ideal + (pace_t'(s2_step_high_r) << PACE_BYTES_W);
  assign s2_due_now = (s2_entry_r.pace_idle && s2_raise_r) || s2_due_ahead[PACE_T_W-1] ||
      s2_due_ahead_less[PACE_T_W-1];

  // Bounded credit. A paced grant's ideal departure is raised to at least
  // now plus the paced lead minus pace_credit_ns, so a connection that fell
  // behind can catch up by only a few frames.
  assign s2_grant_ideal = s2_below_credit_r ? {s2_credit_floor_r, PACE_FRAC_W'(0)} :
      s2_entry_r.pace_ideal;

  // Deficits are two's complement, and credit means above zero
  assign s2_credit = !s2_entry_r.deficit[DEFICIT_W-1] && (s2_entry_r.deficit != '0);

  // The deficit arrives charged
  assign s2_spent = s2_entry_r.deficit[DEFICIT_W-1] || (s2_entry_r.deficit == '0);
  assign s2_deficit_refill = s2_entry_r.deficit + DEFICIT_W'(QUANTUM_BYTES);

  always_comb begin
    s2_write = s2_entry_r;
    s2_write.pace_ideal = s2_ideal_adv;
    cal_insert = 1'b0;

    // A departure past the calendar ring comes round early and is filed again
    if (s2_op_r == OP_CAL && s2_cal_early_r) begin
      s2_write.pace_due = 1'b0;
    end

    if (s2_op_r == OP_POP_CTRL) begin
      s2_write.in_ctrl_list = 1'b0;
    end
    if (s2_op_r == OP_POP_DATA || s2_op_r == OP_POP_PACED) begin
      s2_write.in_data_list = 1'b0;
      if (s2_grant_data || !s2_data_elig) begin
        s2_write.pace_due = 1'b0;
      end
      if (!s2_data_elig && s2_credit) begin
        s2_write.deficit = '0;
      end
    end
    if (s2_paced) begin
      s2_write.deficit = '0;
    end
    if (s2_grant_data) begin
      s2_write.pace_idle = 1'b0;
      if (s2_paced) begin
        s2_write.pace_ideal = s2_grant_ideal;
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

    // Pacing
    if (s2_valid_r && s2_paced && !s2_write.in_flight) begin
      if (!s2_data_elig) begin
        s2_write.pace_idle = 1'b1;
      end else if (!s2_write.pace_due && !s2_write.in_cal && !s2_write.in_data_list) begin
        s2_write.pace_idle = 1'b0;
        s2_write.pace_ideal = cal_ideal;
        if (s2_due_now) begin
          s2_write.pace_due = 1'b1;
        end else begin
          cal_insert = 1'b1;
          s2_write.in_cal = 1'b1;
        end
      end
    end

    // A connection that spent its quantum waits for the next round with a refill
    if (s2_valid_r && s2_data_elig && (!s2_paced || s2_write.pace_due) &&
        !s2_write.in_data_list && !s2_write.in_flight) begin
      s2_write.in_data_list = 1'b1;
      if (!s2_paced && s2_spent) begin
        s2_write.deficit = s2_deficit_refill;
      end
    end
  end

  // A popped connection has left its list, so putting it back is a push
  assign ctrl_push = s2_valid_r && s2_write.in_ctrl_list &&
      (!s2_entry_r.in_ctrl_list || s2_op_r == OP_POP_CTRL);
  assign paced_push = s2_valid_r && s2_write.in_data_list && s2_paced &&
      (!s2_entry_r.in_data_list || s2_op_r == OP_POP_DATA || s2_op_r == OP_POP_PACED);

  // The unpaced push is formed apart from the list bit, from terms that skip
  // the pacing arithmetic, because it reaches the round's empty flag and so
  // the next pop and the table read address in the same cycle
  assign data_push = s2_valid_r && !s2_paced && s2_data_elig && !s2_entry_r.in_flight &&
      !s2_grant_ctrl && !s2_grant_data &&
      (!s2_entry_r.in_data_list || s2_op_r == OP_POP_DATA || s2_op_r == OP_POP_PACED);
  assign data_push_next = data_push && s2_spent;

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

  // Grants, booked on the wire on their way out. A data grant books its
  // sendable bytes up to the connection's full segment, and a retransmission
  // a full segment, each with the connection's own header. Paced and unpaced
  // grants book alike.
  logic grant_push;
  logic grant_req_ready;
  seq_t s2_to_end;
  seq_t s2_to_limit;
  seq_t s2_sendable;
  logic [PACE_BYTES_W-1:0] s2_data_wire;

  assign s2_to_end = s2_entry_r.queued_end - s2_entry_r.snd_nxt;
  assign s2_to_limit = s2_entry_r.snd_limit - s2_entry_r.snd_nxt;
  assign s2_sendable = (s2_to_end < s2_to_limit) ? s2_to_end : s2_to_limit;
  assign s2_data_wire = ((s2_entry_r.rtx_pending || !s2_data_avail ||
                          s2_sendable >= seq_t'(s2_entry_r.frame_payload)) ?
      PACE_BYTES_W'(s2_entry_r.frame_payload) : s2_sendable[PACE_BYTES_W-1:0]) +
      PACE_BYTES_W'(s2_entry_r.frame_extra);

  always_comb begin
    grant_req = '0;
    grant_req.grant.conn = conn_id_t'(s2_conn_r);
    grant_req.grant.inc = s2_entry_r.inc;
    grant_req.grant.kind = s2_grant_ctrl ? GRANT_CTRL : (s2_paced ? GRANT_PACED : GRANT_DATA);
    grant_req.grant.ctrl = s2_grant_ctrl ? s2_entry_r.ctrl : '0;
    grant_req.ideal = s2_grant_ideal;
    grant_req.wire_bytes = s2_grant_ctrl ? PACE_BYTES_W'(PACE_CTRL_WIRE_BYTES) : s2_data_wire;
  end

  assign grant_push = s2_grant_ctrl || s2_grant_data;

  bmj_tx_sched_resv #(
      .DATA_W     (DATA_W),
      .GRANT_DEPTH(GRANT_DEPTH)
  ) u_resv (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_now_ns     (now_r),
      .i_now_lead_ns(now_lead_r),
      .i_now_paced_ns(now_paced_r),
      .i_ctrl_listed(ctrl_head_valid),
      .i_data_listed(data_head_valid),
      .i_data_waiting(data_waiting),
      .i_ctrl_pop   (ctrl_pop),
      .i_data_pop   (data_pop),

      .i_req_valid  (grant_push),
      .i_req        (grant_req),
      .o_req_ready  (grant_req_ready),
      .o_count      (grant_count),
      .o_paced_count(paced_grant_count),
      .o_open       (resv_open),
      .o_grant_valid(o_grant_valid),
      .i_grant_ready(i_grant_ready),
      .o_grant      (o_grant),
      .i_raw_valid  (i_raw_book_valid),
      .i_raw_len    (i_raw_book_len),
      .o_raw_ready  (o_raw_book_ready),
      .o_raw_depart_ns(o_raw_book_depart_ns),
      .i_lane_valid (i_lane_wire_valid),
      .i_lane_len   (i_lane_wire_len),
      .i_started_valid(i_started_valid),
      .i_started_ns (i_started_ns),
      .i_kind_valid (i_kind_valid),
      .i_kind_ctrl  (i_kind_ctrl),
      .i_kind_ns    (i_kind_ns),
      .o_next_valid (o_next_resv_valid),
      .o_next_ns    (o_next_resv_ns),
      .o_after_valid(o_after_resv_valid),
      .o_after_ns   (o_after_resv_ns),
      .o_prot_valid (o_prot_resv_valid),
      .o_prot_ns    (o_prot_resv_ns),
      .o_ctrl_raw_valid(o_ctrl_raw_resv_valid),
      .o_ctrl_raw_ns(o_ctrl_raw_resv_ns),
      .o_starve_event(o_starve_event)
  );

  // List entries, control, data and calendar together
  logic [USED_W-1:0] used_r;
  logic [1:0] used_in;
  logic [1:0] used_out;

  assign used_in  = 2'(ctrl_push) + 2'(data_push) + 2'(cal_insert);
  assign used_out = 2'(ctrl_pop) + 2'(data_pop) + 2'(cal_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r <= '0;
    end else begin
      used_r <= used_r + USED_W'(used_in) - USED_W'(used_out);
    end
  end

  assign o_used = used_r;

  // Only the fetch lead is read from the configuration
  logic unused_inputs;
  assign unused_inputs = ^{i_cfg, i_time_ns[63:PACE_NS_W]};


  // Checks
`ifndef SYNTHESIS
  pace_ns_t cal_ahead_check;

  assign cal_ahead_check = cal_ideal[PACE_T_W-1:PACE_FRAC_W] - now_paced_r;

  a_grant_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_push |-> grant_req_ready);
  a_one_grant_per_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(s2_grant_ctrl && s2_grant_data));
  a_no_ops_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_active |-> !s1_valid_r);
  a_barrier_ack_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_barrier_ack |=> !o_barrier_ack);
  a_paced_grant_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s2_grant_data && s2_paced) |-> s2_entry_r.pace_due);
  a_idle_no_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s2_valid_r && s2_entry_r.pace_idle) |-> (s2_step_low_r == '0 && s2_step_high_r == '0));
  a_data_push_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      data_push == (s2_valid_r && s2_write.in_data_list && !s2_paced &&
                    (!s2_entry_r.in_data_list || s2_op_r == OP_POP_DATA ||
                     s2_op_r == OP_POP_PACED)));
  a_due_now :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_due_now == (cal_ahead_check[PACE_NS_W-1] || (cal_ahead_check == '0)));
  a_charge_in_s1b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s1_valid_r && !s1_feedback) |-> (s1_charge == '0));
  a_s1b_slot_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1b_valid_r |-> !s1_valid_r);
  a_used_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (int'(used_r) + int'(used_in) >= int'(used_out)) &&
      (int'(used_r) + int'(used_in) - int'(used_out) <= 3 * N_CONN));
  a_cal_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cal_insert |-> !s2_entry_r.in_cal);
`endif

endmodule

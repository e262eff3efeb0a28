// Three-level timing wheel with a 1 us tick
//
// Commands, cascade re-files and slot detaches pass one at a time through a
// three-stage pipeline (issue, decide, write) that reads and writes separate
// head, next-link, previous-link and record RAMs, with forwarding between
// back-to-back operations. The walk drains a detached level-0 slot from its own
// copies of the next-link and record RAMs at one record per cycle, so it keeps
// its rate while commands are filed beside it.
module bmj_timer_wheel
  import bmj_pkg::*;
#(
    parameter  int N_REC = 16384,
    localparam int REC_W = $clog2(N_REC)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_run,
    input logic [TICK_W-1:0] i_now_us,

    // Command queue head; the command word follows one cycle after the pop
    input logic i_cmd_valid,
    output logic o_cmd_pop,
    input logic [REC_W-1:0] i_cmd_rec,
    input tmr_cmd_t i_cmd,
    input logic i_cmd_barrier,
    output logic o_cmd_defer,
    output logic [REC_W-1:0] o_defer_rec,

    // A command whose effect is in the wheel
    output logic o_filed,
    output logic [REC_W-1:0] o_filed_rec,
    output logic o_filed_barrier,
    output logic o_filed_armed,
    output logic [GEN_W-1:0] o_filed_gen,
    output logic [TICK_W-1:0] o_filed_deadline,

    // Release stage
    output logic o_rel_valid,
    output logic [REC_W-1:0] o_rel_rec,
    output logic [TICK_W-1:0] o_rel_tick,
    output logic [5:0] o_rel_bin,
    output logic [GEN_W-1:0] o_rel_gen,
    output logic [INC_W-1:0] o_rel_inc,
    input logic [TICK_W-1:0] i_release_tick,
    output logic [REC_W-1:0] o_next_rel_rec,
    output logic [REC_W-1:0] o_query_rec,
    input logic i_query_full,

    // Sweep
    output logic o_sweep_valid,
    output logic [REC_W-1:0] o_sweep_rec,
    output logic o_init_done
);

  localparam int HEAD_ADDR_W = 13;
  localparam int HEAD_DEPTH = 1 << HEAD_ADDR_W;
  localparam int SLOT_BITS = $clog2(TIMER_SLOTS);
  localparam int SWEEP_DEPTH = (N_REC > HEAD_DEPTH) ? N_REC : HEAD_DEPTH;
  localparam int SWEEP_W = $clog2(SWEEP_DEPTH);

  typedef struct packed {
    logic valid;
    logic [REC_W-1:0] rec;
  } link_t;

  typedef struct packed {
    link_t [1:0] list;
    logic alt;
  } head_t;

  // A level-0 record counts as linked only while its mark equals the walk's
  // mark for it, because the walk flips the mark instead of writing the record
  typedef struct packed {
    logic linked;
    logic mark;
    logic cancelled;
    logic [TICK_W-1:0] deadline_us;
    logic [9:0] frac_ns;
    logic [GEN_W-1:0] gen;
    logic [INC_W-1:0] inc;
    logic [HEAD_ADDR_W-1:0] haddr;
    logic list;
  } info_t;

  typedef enum logic [2:0] {
    OP_CMD,
    OP_REFILE,
    OP_WALK_DETACH,
    OP_CASC_DETACH
  } op_e;

  typedef enum logic [2:0] {
    ACT_NONE,
    ACT_INSERT,
    ACT_UNLINK,
    ACT_MOVE,
    ACT_REWRITE,
    ACT_RELEASE,
    ACT_DETACH,
    ACT_DEFER
  } act_e;

  typedef struct packed {
    logic en;
    logic [HEAD_ADDR_W-1:0] addr;
    head_t data;
  } head_wr_t;

  typedef struct packed {
    logic en;
    logic [REC_W-1:0] addr;
    link_t data;
  } link_wr_t;

  typedef struct packed {
    logic en;
    logic [REC_W-1:0] addr;
    info_t data;
  } info_wr_t;

  // Sweep
  logic sweeping_r;
  logic [SWEEP_W-1:0] sweep_r;

  // Issue
  logic issue_replay;
  logic issue_walk;
  logic issue_casc;
  logic issue_cmd;
  logic issue_refile;
  logic issue_valid;
  op_e issue_op;
  logic [REC_W-1:0] issue_rec;
  logic issue_casc_list;
  logic [HEAD_ADDR_W-1:0] casc_next_addr;

  // Decide stage (A)
  logic a_valid_r;
  op_e a_op_r;
  logic a_replay_r;
  logic [REC_W-1:0] a_rec_r;
  tmr_cmd_t a_replay_cmd_r;
  logic a_replay_barrier_r;
  logic [HEAD_ADDR_W-1:0] a_addr_r;
  logic a_walk_seen_r;
  logic [HEAD_ADDR_W-1:0] a_walk_addr_r;
  tmr_cmd_t a_cmd;
  logic a_barrier;
  info_t a_info;
  link_t a_next;
  link_t a_prev;
  logic a_mark;
  logic a_linked;
  logic a_in_walk;
  logic a_in_casc;
  act_e a_act;
  info_t a_new_info;
  logic [HEAD_ADDR_W-1:0] a_head_addr;
  logic [TICK_W-1:0] a_deadline;
  logic [TICK_W-1:0] delta_us;
  logic [20:0] delta_rev;
  logic place_release;
  logic [HEAD_ADDR_W-1:0] place_addr;
  logic [TICK_W-1:0] rearm_step;

  // Write stage (B)
  logic b_valid_r;
  op_e b_op_r;
  act_e b_act_r;
  logic [REC_W-1:0] b_rec_r;
  logic b_barrier_r;
  info_t b_info_r;
  link_t b_next_r;
  link_t b_prev_r;
  logic [HEAD_ADDR_W-1:0] b_addr_r;
  head_t b_head;
  logic b_was_first;
  head_wr_t b_head_wr;
  link_wr_t b_next_wr;
  link_wr_t b_prev_wr;
  info_wr_t b_info_wr;

  // Last cycle's writes, for reads that could not see them
  head_wr_t wb1_head_r;
  link_wr_t wb1_next_r;
  link_wr_t wb1_prev_r;
  info_wr_t wb1_info_r;

  // Replay of the insert half of a move
  logic replay_r;
  logic [REC_W-1:0] replay_rec_r;
  tmr_cmd_t replay_cmd_r;
  logic replay_barrier_r;

  // Walk
  logic [TICK_W-1:0] walk_next_r;
  logic walk_active_r;
  logic walk_loaded_r;
  logic [HEAD_ADDR_W-1:0] walk_addr_r;
  link_t [1:0] walk_cur_r;
  logic walk_turn_r;
  logic walk_got_r;
  logic walk_got_list_r;
  logic [REC_W-1:0] walk_rec_r;
  logic walk_due;
  logic walk_blocked;
  logic walk_read;
  logic walk_done;
  logic [TICK_W-1:0] walk_ahead;
  logic [TICK_W-1:0] release_gap;

  // Cascade
  logic casc1_pend_r;
  logic casc2_pend_r;
  logic casc_active_r;
  logic casc_loaded_r;
  logic [HEAD_ADDR_W-1:0] casc_addr_r;
  link_t [1:0] casc_cur_r;
  logic casc_turn_r;
  logic casc_got_r;
  logic casc_got_list_r;
  logic [1:0] casc_can;
  logic casc_done;

  // RAM ports
  logic [REC_W-1:0] next_w_rd_addr;
  link_t next_c_rd_data;
  link_t next_w_rd_data;
  link_t prev_rd_data;
  info_t info_c_rd_data;
  info_t info_w_rd_data;
  logic mark_rd_data;
  head_t head_rd_data;
  logic head_wr_en;
  logic [HEAD_ADDR_W-1:0] head_wr_addr;
  head_t head_wr_data;
  logic info_wr_en;
  logic [REC_W-1:0] info_wr_addr;
  info_t info_wr_data;

  function automatic logic [HEAD_ADDR_W-1:0] level0_addr(input logic [TICK_W-1:0] deadline);
    return {1'b0, deadline[SLOT_BITS], deadline[SLOT_BITS-1:0]};
  endfunction

  function automatic logic upper_level(input logic [HEAD_ADDR_W-1:0] haddr);
    return haddr[HEAD_ADDR_W-1];
  endfunction

  function automatic link_t fwd_link(input link_t data, input logic [REC_W-1:0] addr,
                                     input link_wr_t older, input link_wr_t newer);
    link_t value;
    value = data;
    if (older.en && older.addr == addr) begin
      value = older.data;
    end
    if (newer.en && newer.addr == addr) begin
      value = newer.data;
    end
    return value;
  endfunction

  assign o_init_done = !sweeping_r;
  assign o_sweep_valid = sweeping_r && (int'(sweep_r) < N_REC);
  assign o_sweep_rec = REC_W'(sweep_r);

  // Walk and cascade triggers
  assign walk_ahead = walk_next_r - i_now_us;
  assign release_gap = walk_next_r - i_release_tick;
  assign walk_due = i_run && (walk_ahead[TICK_W-1] || (walk_ahead <= 1));
  assign walk_blocked = !release_gap[TICK_W-1] && (release_gap > 1) ||
      ((walk_next_r[SLOT_BITS-1:0] == '0) && (casc1_pend_r || casc2_pend_r || casc_active_r));
  assign casc_next_addr = casc2_pend_r ? {3'b110, walk_next_r[31:22] + 10'd1} :
      {2'b10, walk_next_r[21:11] + 11'd1};

  // Issue order: replay, walk detach, cascade detach, command, cascade re-file.
  // A record already in the decide stage waits one cycle, so two operations of
  // one record are always two cycles apart and forward only from last cycle.
  always_comb begin
    for (int l = 0; l < 2; l++) begin
      casc_can[l] = casc_loaded_r && casc_cur_r[l].valid && !(casc_got_r && casc_got_list_r == l[0]);
    end
    issue_casc_list = casc_can[casc_turn_r] ? casc_turn_r : !casc_turn_r;
  end

  assign walk_read = walk_loaded_r && walk_cur_r[walk_turn_r].valid &&
      !(a_valid_r && a_act == ACT_RELEASE);

  assign issue_replay = replay_r;
  assign issue_walk = !sweeping_r && !issue_replay && walk_due && !walk_blocked && !walk_active_r;
  assign issue_casc = !sweeping_r && !issue_replay && !issue_walk && i_run &&
      (casc1_pend_r || casc2_pend_r) && !casc_active_r;
  assign issue_cmd = !sweeping_r && !issue_replay && !issue_walk && !issue_casc && i_run &&
      i_cmd_valid && !(a_valid_r && a_op_r != OP_WALK_DETACH && a_op_r != OP_CASC_DETACH &&
                       a_rec_r == i_cmd_rec);
  assign issue_refile = !sweeping_r && !issue_replay && !issue_walk && !issue_casc && !issue_cmd &&
      !walk_read && (casc_can != '0) &&
      !(a_valid_r && a_op_r != OP_WALK_DETACH && a_op_r != OP_CASC_DETACH &&
        a_rec_r == casc_cur_r[issue_casc_list].rec);
  assign issue_valid = issue_replay || issue_walk || issue_casc || issue_cmd || issue_refile;
  assign o_cmd_pop = issue_cmd;

  always_comb begin
    issue_op  = OP_CMD;
    issue_rec = i_cmd_rec;
    if (issue_replay) begin
      issue_rec = replay_rec_r;
    end else if (issue_walk) begin
      issue_op = OP_WALK_DETACH;
    end else if (issue_casc) begin
      issue_op = OP_CASC_DETACH;
    end else if (issue_refile) begin
      issue_op  = OP_REFILE;
      issue_rec = casc_cur_r[issue_casc_list].rec;
    end
  end

  // Decide stage inputs, with last cycle's writes and this cycle's link writes forwarded
  always_comb begin
    a_cmd = a_replay_r ? a_replay_cmd_r : i_cmd;
    a_barrier = a_replay_r ? a_replay_barrier_r : i_cmd_barrier;
    a_info = info_c_rd_data;
    if (wb1_info_r.en && wb1_info_r.addr == a_rec_r) begin
      a_info = wb1_info_r.data;
    end
    a_next = fwd_link(next_c_rd_data, a_rec_r, wb1_next_r, b_next_wr);
    a_prev = fwd_link(prev_rd_data, a_rec_r, wb1_prev_r, b_prev_wr);
    a_mark = mark_rd_data;
    a_linked = a_info.linked && (upper_level(a_info.haddr) || (a_info.mark == a_mark));
    a_in_walk = a_linked && !upper_level(a_info.haddr) &&
        ((walk_active_r && a_info.haddr == walk_addr_r) ||
         (a_walk_seen_r && a_info.haddr == a_walk_addr_r));
    a_in_casc = a_linked && casc_active_r && (a_info.haddr == casc_addr_r);
  end

  // Where a deadline is filed, relative to the walk position
  always_comb begin
    a_deadline = (a_op_r == OP_REFILE) ? a_info.deadline_us : a_cmd.deadline_us;
    delta_us = a_deadline - walk_next_r;
    delta_rev = a_deadline[31:11] - walk_next_r[31:11];
    place_release = delta_us[TICK_W-1];
    if (delta_rev <= 21'd1) begin
      place_addr = level0_addr(a_deadline);
    end else if (delta_rev <= 21'd2048) begin
      place_addr = {2'b10, a_deadline[21:11]};
    end else begin
      place_addr = {3'b110, a_deadline[31:22]};
    end
  end

  assign rearm_step = a_cmd.deadline_us - a_info.deadline_us;

  // Decision: structural at level 0 and for early arms and barriers, in place otherwise
  always_comb begin
    a_act = ACT_NONE;
    a_new_info = a_info;
    a_new_info.mark = a_mark;
    a_head_addr = a_info.haddr;
    if (a_op_r == OP_WALK_DETACH || a_op_r == OP_CASC_DETACH) begin
      a_act = ACT_DETACH;
      a_head_addr = a_addr_r;
    end else if (a_op_r == OP_REFILE) begin
      if (a_info.cancelled) begin
        a_act = ACT_REWRITE;
        a_new_info.linked = 1'b0;
      end else if (place_release) begin
        a_act = ACT_RELEASE;
        a_new_info.linked = 1'b0;
      end else begin
        a_act = ACT_INSERT;
        a_head_addr = place_addr;
        a_new_info.haddr = place_addr;
      end
    end else if (a_cmd.op == TMR_ARM) begin
      a_new_info.cancelled = 1'b0;
      a_new_info.deadline_us = a_cmd.deadline_us;
      a_new_info.frac_ns = (a_cmd.deadline_frac_ns > 16'd999) ? 10'd999 : a_cmd.deadline_frac_ns[9:0];
      a_new_info.gen = a_cmd.gen;
      a_new_info.inc = a_cmd.inc;
      if (!a_linked) begin
        a_new_info.linked = 1'b0;
        if (place_release) begin
          a_act = i_query_full ? ACT_DEFER : ACT_RELEASE;
        end else begin
          a_act = ACT_INSERT;
          a_head_addr = place_addr;
          a_new_info.haddr = place_addr;
        end
      end else if (a_in_walk) begin
        a_act = ACT_DEFER;
      end else if (a_in_casc || (!place_release && place_addr == a_info.haddr) || (upper_level(
              a_info.haddr
          ) && !rearm_step[TICK_W-1])) begin
        a_act = ACT_REWRITE;
        a_new_info.mark = a_info.mark;
      end else begin
        a_act = ACT_MOVE;
        a_new_info = a_info;
        a_new_info.linked = 1'b0;
      end
    end else begin
      if (!a_linked) begin
        a_act = ACT_NONE;
      end else if (a_in_walk) begin
        a_act = ACT_DEFER;
      end else if (a_in_casc || (upper_level(a_info.haddr) && !a_barrier)) begin
        a_act = ACT_REWRITE;
        a_new_info.mark = a_info.mark;
        a_new_info.cancelled = 1'b1;
      end else begin
        a_act = ACT_UNLINK;
        a_new_info.linked = 1'b0;
      end
    end
    if (!a_valid_r) begin
      a_act = ACT_NONE;
    end
  end

  // The release stage reads its entry state a cycle ahead: the query for the
  // record being issued, and the record that may be added in the next cycle
  assign o_query_rec = issue_rec;
  assign o_next_rel_rec = walk_read ? walk_cur_r[walk_turn_r].rec : a_rec_r;
  assign o_cmd_defer = a_valid_r && (a_act == ACT_DEFER);
  assign o_defer_rec = a_rec_r;

  // Write stage: the head read in the decide stage, with last cycle's head write forwarded
  always_comb begin
    b_head = head_rd_data;
    if (wb1_head_r.en && wb1_head_r.addr == b_addr_r) begin
      b_head = wb1_head_r.data;
    end
    b_was_first = b_head.list[b_info_r.list].valid && (b_head.list[b_info_r.list].rec == b_rec_r);
  end

  always_comb begin
    b_head_wr = '0;
    b_next_wr = '0;
    b_prev_wr = '0;
    b_info_wr = '0;
    b_head_wr.addr = b_addr_r;
    b_head_wr.data = b_head;
    b_info_wr.addr = b_rec_r;
    b_info_wr.data = b_info_r;
    if (b_valid_r) begin
      unique case (b_act_r)
        ACT_INSERT: begin
          b_head_wr.en = 1'b1;
          b_head_wr.data.alt = !b_head.alt;
          b_head_wr.data.list[b_head.alt] = '{valid: 1'b1, rec: b_rec_r};
          b_next_wr = '{en: 1'b1, addr: b_rec_r, data: b_head.list[b_head.alt]};
          b_prev_wr = '{
              en: b_head.list[b_head.alt].valid,
              addr: b_head.list[b_head.alt].rec,
              data: '{valid: 1'b1, rec: b_rec_r}
          };
          b_info_wr.en = 1'b1;
          b_info_wr.data.linked = 1'b1;
          b_info_wr.data.list = b_head.alt;
        end

        // A record first in its list has a stale previous link, so the head decides
        ACT_UNLINK, ACT_MOVE: begin
          if (b_was_first) begin
            b_head_wr.en = 1'b1;
            b_head_wr.data.list[b_info_r.list] = b_next_r;
          end else begin
            b_next_wr = '{en: 1'b1, addr: b_prev_r.rec, data: b_next_r};
          end
          b_prev_wr = '{
              en: b_next_r.valid,
              addr: b_next_r.rec,
              data: b_was_first ? link_t'('0) : b_prev_r
          };
          b_info_wr.en = 1'b1;
        end

        ACT_REWRITE, ACT_RELEASE: begin
          b_info_wr.en = 1'b1;
        end

        ACT_DETACH: begin
          b_head_wr.en   = 1'b1;
          b_head_wr.data = '0;
        end

        default: begin
        end
      endcase
    end
  end

  assign o_filed = b_valid_r && (b_op_r == OP_CMD) && (b_act_r != ACT_MOVE);
  assign o_filed_rec = b_rec_r;
  assign o_filed_barrier = b_barrier_r;
  assign o_filed_armed = (b_act_r == ACT_INSERT) || (b_act_r == ACT_RELEASE) ||
      ((b_act_r == ACT_REWRITE) && b_info_r.linked && !b_info_r.cancelled);
  assign o_filed_gen = b_info_r.gen;
  assign o_filed_deadline = b_info_r.deadline_us;

  // Pipeline registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
      b_valid_r <= 1'b0;
      replay_r <= 1'b0;
      wb1_head_r.en <= 1'b0;
      wb1_next_r.en <= 1'b0;
      wb1_prev_r.en <= 1'b0;
      wb1_info_r.en <= 1'b0;
    end else begin
      a_valid_r  <= issue_valid;
      b_valid_r  <= a_valid_r && (a_act != ACT_DEFER) && (a_act != ACT_NONE || a_op_r == OP_CMD);
      replay_r   <= a_valid_r && (a_act == ACT_MOVE);
      wb1_head_r <= b_head_wr;
      wb1_next_r <= b_next_wr;
      wb1_prev_r <= b_prev_wr;
      wb1_info_r <= b_info_wr;
    end
  end

  always_ff @(posedge i_clk) begin
    a_op_r <= issue_op;
    a_replay_r <= issue_replay;
    a_rec_r <= issue_rec;
    a_replay_cmd_r <= replay_cmd_r;
    a_replay_barrier_r <= replay_barrier_r;
    a_addr_r <= issue_walk ? level0_addr(walk_next_r) : casc_next_addr;
    a_walk_seen_r <= walk_active_r;
    a_walk_addr_r <= walk_addr_r;

    b_op_r <= a_op_r;
    b_act_r <= a_act;
    b_rec_r <= a_rec_r;
    b_barrier_r <= a_barrier;
    b_info_r <= a_new_info;
    b_next_r <= a_next;
    b_prev_r <= a_prev;
    b_addr_r <= a_head_addr;

    replay_rec_r <= a_rec_r;
    replay_cmd_r <= a_cmd;
    replay_barrier_r <= a_barrier;
  end

  // Walk: detach a level-0 slot through the pipeline, then drain both lists
  assign walk_done = !walk_cur_r[0].valid && !walk_cur_r[1].valid &&
      !(walk_got_r && next_w_rd_data.valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_next_r <= '0;
      walk_active_r <= 1'b0;
      walk_loaded_r <= 1'b0;
      walk_got_r <= 1'b0;
      walk_turn_r <= 1'b0;
      casc1_pend_r <= 1'b0;
      casc2_pend_r <= 1'b0;
    end else begin
      walk_got_r <= walk_read;
      if (walk_read) begin
        walk_got_list_r <= walk_turn_r;
        walk_rec_r <= walk_cur_r[walk_turn_r].rec;
      end
      walk_turn_r <= !walk_turn_r;

      // A new revolution needs the next level-1 slot, and every 2048 the next level-2 slot
      if (issue_walk) begin
        walk_next_r   <= walk_next_r + 1'b1;
        walk_active_r <= 1'b1;
        walk_addr_r   <= level0_addr(walk_next_r);
        if (walk_next_r[SLOT_BITS-1:0] == '0) begin
          casc1_pend_r <= 1'b1;
          if (walk_next_r[21:11] == '1) begin
            casc2_pend_r <= 1'b1;
          end
        end
      end

      if (b_valid_r && b_op_r == OP_WALK_DETACH) begin
        walk_cur_r <= b_head.list;
        walk_loaded_r <= 1'b1;
      end else begin
        if (walk_got_r) begin
          walk_cur_r[walk_got_list_r] <= next_w_rd_data;
        end
        if (walk_loaded_r && walk_done) begin
          walk_loaded_r <= 1'b0;
          walk_active_r <= 1'b0;
        end
      end

      if (issue_casc) begin
        if (casc2_pend_r) begin
          casc2_pend_r <= 1'b0;
        end else begin
          casc1_pend_r <= 1'b0;
        end
      end
    end
  end

  // Cascade: detach a level-1 or level-2 slot, then re-file each record through the pipeline
  assign casc_done = !casc_cur_r[0].valid && !casc_cur_r[1].valid &&
      !(casc_got_r && next_w_rd_data.valid) && !(a_valid_r && a_op_r == OP_REFILE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      casc_active_r <= 1'b0;
      casc_loaded_r <= 1'b0;
      casc_got_r <= 1'b0;
      casc_turn_r <= 1'b0;
    end else begin
      casc_got_r <= issue_refile;
      if (issue_refile) begin
        casc_got_list_r <= issue_casc_list;
        casc_turn_r <= !issue_casc_list;
      end
      if (issue_casc) begin
        casc_active_r <= 1'b1;
        casc_addr_r   <= casc_next_addr;
      end
      if (b_valid_r && b_op_r == OP_CASC_DETACH) begin
        casc_cur_r <= b_head.list;
        casc_loaded_r <= 1'b1;
      end else begin
        if (casc_got_r) begin
          casc_cur_r[casc_got_list_r] <= next_w_rd_data;
        end
        if (casc_loaded_r && casc_done) begin
          casc_loaded_r <= 1'b0;
          casc_active_r <= 1'b0;
        end
      end
    end
  end

  // Release port: the walk yields a cycle to the pipeline when it releases a record
  always_comb begin
    o_rel_valid = 1'b0;
    o_rel_rec   = b_rec_r;
    o_rel_tick  = b_info_r.deadline_us;
    o_rel_bin   = b_info_r.frac_ns[9:4];
    o_rel_gen   = b_info_r.gen;
    o_rel_inc   = b_info_r.inc;
    if (walk_got_r) begin
      o_rel_valid = 1'b1;
      o_rel_rec   = walk_rec_r;
      o_rel_tick  = info_w_rd_data.deadline_us;
      o_rel_bin   = info_w_rd_data.frac_ns[9:4];
      o_rel_gen   = info_w_rd_data.gen;
      o_rel_inc   = info_w_rd_data.inc;
    end else if (b_valid_r && b_act_r == ACT_RELEASE) begin
      o_rel_valid = 1'b1;
    end
  end

  // Sweep of the record and head RAMs after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweeping_r <= 1'b1;
      sweep_r <= '0;
    end else if (sweeping_r) begin
      sweep_r <= sweep_r + 1'b1;
      if (int'(sweep_r) == SWEEP_DEPTH - 1) begin
        sweeping_r <= 1'b0;
      end
    end
  end

  always_comb begin
    head_wr_en   = b_head_wr.en;
    head_wr_addr = b_head_wr.addr;
    head_wr_data = b_head_wr.data;
    info_wr_en   = b_info_wr.en;
    info_wr_addr = b_info_wr.addr;
    info_wr_data = b_info_wr.data;
    if (sweeping_r) begin
      head_wr_en   = (int'(sweep_r) < HEAD_DEPTH);
      head_wr_addr = HEAD_ADDR_W'(sweep_r);
      head_wr_data = '0;
      info_wr_en   = (int'(sweep_r) < N_REC);
      info_wr_addr = REC_W'(sweep_r);
      info_wr_data = '0;
    end
  end

  assign next_w_rd_addr = walk_read ? walk_cur_r[walk_turn_r].rec : casc_cur_r[issue_casc_list].rec;

  // Link RAMs; the walk and the cascade read their own copy of the next links
  bmj_ram_1r1w #(
      .WIDTH  ($bits(link_t)),
      .DEPTH  (N_REC),
      .OUT_REG(0)
  ) u_next_ram (
      .i_clk    (i_clk),
      .i_wr_en  (b_next_wr.en),
      .i_wr_addr(b_next_wr.addr),
      .i_wr_data(b_next_wr.data),
      .i_rd_en  (issue_valid),
      .i_rd_addr(issue_rec),
      .o_rd_data(next_c_rd_data)
  );

  bmj_ram_1r1w #(
      .WIDTH  ($bits(link_t)),
      .DEPTH  (N_REC),
      .OUT_REG(0)
  ) u_next_walk_ram (
      .i_clk    (i_clk),
      .i_wr_en  (b_next_wr.en),
      .i_wr_addr(b_next_wr.addr),
      .i_wr_data(b_next_wr.data),
      .i_rd_en  (walk_read || issue_refile),
      .i_rd_addr(next_w_rd_addr),
      .o_rd_data(next_w_rd_data)
  );

  bmj_ram_1r1w #(
      .WIDTH  ($bits(link_t)),
      .DEPTH  (N_REC),
      .OUT_REG(0)
  ) u_prev_ram (
      .i_clk    (i_clk),
      .i_wr_en  (b_prev_wr.en),
      .i_wr_addr(b_prev_wr.addr),
      .i_wr_data(b_prev_wr.data),
      .i_rd_en  (issue_valid),
      .i_rd_addr(issue_rec),
      .o_rd_data(prev_rd_data)
  );

  // Record RAMs, the walk again with its own copy
  bmj_ram_1r1w #(
      .WIDTH  ($bits(info_t)),
      .DEPTH  (N_REC),
      .OUT_REG(0)
  ) u_info_ram (
      .i_clk    (i_clk),
      .i_wr_en  (info_wr_en),
      .i_wr_addr(info_wr_addr),
      .i_wr_data(info_wr_data),
      .i_rd_en  (issue_valid),
      .i_rd_addr(issue_rec),
      .o_rd_data(info_c_rd_data)
  );

  bmj_ram_1r1w #(
      .WIDTH  ($bits(info_t)),
      .DEPTH  (N_REC),
      .OUT_REG(0)
  ) u_info_walk_ram (
      .i_clk    (i_clk),
      .i_wr_en  (info_wr_en),
      .i_wr_addr(info_wr_addr),
      .i_wr_data(info_wr_data),
      .i_rd_en  (walk_read),
      .i_rd_addr(walk_cur_r[walk_turn_r].rec),
      .o_rd_data(info_w_rd_data)
  );

  // Walk marks, written by the walk alone
  bmj_ram_1r1w #(
      .WIDTH  (1),
      .DEPTH  (N_REC),
      .OUT_REG(0)
  ) u_mark_ram (
      .i_clk    (i_clk),
      .i_wr_en  (walk_got_r),
      .i_wr_addr(walk_rec_r),
      .i_wr_data(!info_w_rd_data.mark),
      .i_rd_en  (issue_valid),
      .i_rd_addr(issue_rec),
      .o_rd_data(mark_rd_data)
  );

  bmj_ram_1r1w #(
      .WIDTH  ($bits(head_t)),
      .DEPTH  (HEAD_DEPTH),
      .OUT_REG(0)
  ) u_head_ram (
      .i_clk    (i_clk),
      .i_wr_en  (head_wr_en),
      .i_wr_addr(head_wr_addr),
      .i_wr_data(head_wr_data),
      .i_rd_en  (a_valid_r),
      .i_rd_addr(a_head_addr),
      .o_rd_data(head_rd_data)
  );

  // Checks
`ifndef SYNTHESIS
  a_one_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {issue_replay, issue_walk, issue_casc, issue_cmd, issue_refile}
  ));
  a_record_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (issue_cmd || issue_refile || issue_replay) && a_valid_r &&
      (a_op_r == OP_CMD || a_op_r == OP_REFILE) |-> (a_rec_r != issue_rec));
  a_refile_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      a_valid_r && a_op_r == OP_REFILE |-> a_info.linked && (a_info.haddr == casc_addr_r));
  a_refile_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      a_valid_r && a_op_r == OP_REFILE && a_act == ACT_RELEASE |-> !i_query_full);
  a_unlink_has_prev :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_valid_r && (b_act_r == ACT_UNLINK || b_act_r == ACT_MOVE) && !b_was_first |-> b_prev_r.valid);
  a_one_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(walk_got_r && b_valid_r && b_act_r == ACT_RELEASE));
  a_release_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rel_valid |-> ((o_rel_tick - i_release_tick) <= 1 || (o_rel_tick - i_release_tick) >= 32'h8000_0000));
  a_walk_cur_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      walk_got_r |-> (info_w_rd_data.haddr == walk_addr_r));
`endif

endmodule

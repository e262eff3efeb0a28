// Three-level timing wheel with a 1 us tick
//
// Records live in doubly linked lists, two per slot with inserts alternating
// between them, so the walk of a slot can follow both lists and move one
// record per cycle into the release stage. Level 0 keeps separate heads for
// two revolutions (by deadline bit 11), so records cascaded ahead never sit
// among the records due now. One engine runs commands and cascade steps one at
// a time, and the walk takes the RAMs whenever the engine is between steps.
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
    output logic o_cmd_defer,

    // Release stage
    output logic o_rel_valid,
    output logic [REC_W-1:0] o_rel_rec,
    output logic [TICK_W-1:0] o_rel_tick,
    output logic [5:0] o_rel_bin,
    output logic [GEN_W-1:0] o_rel_gen,
    output logic [INC_W-1:0] o_rel_inc,
    input logic [TICK_W-1:0] i_release_tick,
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

  typedef struct packed {
    logic linked;
    logic [TICK_W-1:0] deadline_us;
    logic [9:0] frac_ns;
    logic [GEN_W-1:0] gen;
    logic [INC_W-1:0] inc;
    logic [HEAD_ADDR_W-1:0] haddr;
    logic list;
  } info_t;

  typedef enum logic [3:0] {
    ST_SWEEP,
    ST_IDLE,
    ST_CMD_READ,
    ST_UNLINK_HEAD,
    ST_PLACE,
    ST_INSERT_READ,
    ST_INSERT_WRITE,
    ST_INSERT_LINK,
    ST_CASCADE_HEAD,
    ST_CASCADE_DETACH,
    ST_CASCADE_READ,
    ST_CASCADE_PLACE,
    ST_WALK_HEAD,
    ST_WALK_DETACH,
    ST_WALK_STEP
  } state_e;

  state_e state_r;

  // RAM ports
  logic next_wr_en;
  logic [REC_W-1:0] next_wr_addr;
  link_t next_wr_data;
  logic next_rd_en;
  logic [REC_W-1:0] next_rd_addr;
  link_t next_rd_data;
  logic prev_wr_en;
  logic [REC_W-1:0] prev_wr_addr;
  link_t prev_wr_data;
  logic prev_rd_en;
  logic [REC_W-1:0] prev_rd_addr;
  link_t prev_rd_data;
  logic info_wr_en;
  logic [REC_W-1:0] info_wr_addr;
  info_t info_wr_data;
  logic info_rd_en;
  logic [REC_W-1:0] info_rd_addr;
  info_t info_rd_data;
  logic head_wr_en;
  logic [HEAD_ADDR_W-1:0] head_wr_addr;
  head_t head_wr_data;
  logic head_rd_en;
  logic [HEAD_ADDR_W-1:0] head_rd_addr;
  head_t head_rd_data;

  // Engine registers
  logic [REC_W-1:0] rec_r;
  tmr_cmd_t cmd_r;
  info_t info_r;
  link_t next_r;
  link_t prev_r;
  logic [HEAD_ADDR_W-1:0] dest_addr_r;
  link_t old_head_r;

  // Walk and cascade
  logic [TICK_W-1:0] walk_next_r;
  link_t [1:0] walk_cur_r;
  logic walk_turn_r;
  logic casc1_pend_r;
  logic casc2_pend_r;
  logic casc_active_r;
  logic casc_level2_r;
  logic [HEAD_ADDR_W-1:0] casc_addr_r;
  link_t [1:0] casc_cur_r;
  logic casc_turn_r;

  // Placement decision
  logic [TICK_W-1:0] place_deadline;
  logic [20:0] delta_rev;
  logic [TICK_W-1:0] delta_us;
  logic place_release;
  logic [HEAD_ADDR_W-1:0] place_addr;

  logic walk_due;
  logic walk_blocked;
  logic [TICK_W-1:0] walk_ahead;
  logic [TICK_W-1:0] release_gap;
  logic do_walk;
  logic do_cascade;
  logic do_cmd;
  logic casc_avail;
  logic cmd_defer;
  logic casc_lists_valid;
  logic casc_pref_r;
  logic casc_list_r;
  logic walk_got_r;
  logic walk_got_list_r;
  logic [REC_W-1:0] walk_rec_r;
  logic [SWEEP_W-1:0] sweep_r;

  function automatic logic [HEAD_ADDR_W-1:0] level0_addr(input logic [TICK_W-1:0] deadline);
    return {1'b0, deadline[SLOT_BITS], deadline[SLOT_BITS-1:0]};
  endfunction

  // Where a deadline is filed, relative to the walk position
  always_comb begin
    place_deadline = (state_r == ST_PLACE) ? cmd_r.deadline_us : info_r.deadline_us;
    delta_us = place_deadline - walk_next_r;
    delta_rev = place_deadline[31:11] - walk_next_r[31:11];
    place_release = delta_us[TICK_W-1];
    if (delta_rev <= 21'd1) begin
      place_addr = level0_addr(place_deadline);
    end else if (delta_rev <= 21'd2048) begin
      place_addr = {2'b10, place_deadline[21:11]};
    end else begin
      place_addr = {3'b110, place_deadline[31:22]};
    end
  end

  // Scheduling between walk, cascade steps and commands
  assign walk_ahead = walk_next_r - i_now_us;
  assign release_gap = walk_next_r - i_release_tick;
  assign walk_due = i_run && (walk_ahead[TICK_W-1] || (walk_ahead <= 1));
  assign walk_blocked = !release_gap[TICK_W-1] && (release_gap > 1) ||
      ((walk_next_r[SLOT_BITS-1:0] == '0) && (casc1_pend_r || casc2_pend_r || casc_active_r));
  assign do_walk = (state_r == ST_IDLE) && walk_due && !walk_blocked;
  assign casc_lists_valid = casc_cur_r[0].valid || casc_cur_r[1].valid;
  assign casc_avail = (casc_active_r && casc_lists_valid) || (!casc_active_r && (casc1_pend_r || casc2_pend_r));
  assign do_cascade = (state_r == ST_IDLE) && !do_walk && casc_avail && (!i_cmd_valid || casc_pref_r);
  assign do_cmd = (state_r == ST_IDLE) && !do_walk && !do_cascade && i_cmd_valid && i_run;
  assign o_cmd_pop = do_cmd;
  assign o_query_rec = rec_r;
  assign o_init_done = (state_r != ST_SWEEP);
  assign o_sweep_valid = (state_r == ST_SWEEP) && (int'(sweep_r) < N_REC);
  assign o_sweep_rec = REC_W'(sweep_r);

  // RAM port use by state
  always_comb begin
    next_wr_en = 1'b0;
    next_wr_addr = rec_r;
    next_wr_data = next_r;
    next_rd_en = 1'b0;
    next_rd_addr = rec_r;
    prev_wr_en = 1'b0;
    prev_wr_addr = rec_r;
    prev_wr_data = prev_r;
    prev_rd_en = 1'b0;
    prev_rd_addr = rec_r;
    info_wr_en = 1'b0;
    info_wr_addr = rec_r;
    info_wr_data = info_r;
    info_rd_en = 1'b0;
    info_rd_addr = rec_r;
    head_wr_en = 1'b0;
    head_wr_addr = dest_addr_r;
    head_wr_data = head_rd_data;
    head_rd_en = 1'b0;
    head_rd_addr = dest_addr_r;
    o_rel_valid = 1'b0;
    o_rel_rec = rec_r;
    o_rel_tick = info_r.deadline_us;
    o_rel_bin = info_r.frac_ns[9:4];
    o_rel_gen = info_r.gen;
    o_rel_inc = info_r.inc;
    o_cmd_defer = 1'b0;

    unique case (state_r)
      ST_SWEEP: begin
        info_wr_en   = (int'(sweep_r) < N_REC);
        info_wr_addr = REC_W'(sweep_r);
        info_wr_data = '0;
        head_wr_en   = (int'(sweep_r) < HEAD_DEPTH);
        head_wr_addr = HEAD_ADDR_W'(sweep_r);
        head_wr_data = '0;
      end

      ST_IDLE: begin
        if (do_walk) begin
          head_rd_en   = 1'b1;
          head_rd_addr = level0_addr(walk_next_r);
        end else if (do_cascade && !casc_active_r) begin
          head_rd_en = 1'b1;
          head_rd_addr = casc2_pend_r ? {3'b110, walk_next_r[31:22] + 10'd1} :
              {2'b10, walk_next_r[21:11] + 11'd1};
        end else if (do_cascade) begin
          next_rd_en   = 1'b1;
          info_rd_en   = 1'b1;
          next_rd_addr = casc_cur_r[casc_pick()].rec;
          info_rd_addr = casc_cur_r[casc_pick()].rec;
        end else if (do_cmd) begin
          next_rd_en   = 1'b1;
          prev_rd_en   = 1'b1;
          info_rd_en   = 1'b1;
          next_rd_addr = i_cmd_rec;
          prev_rd_addr = i_cmd_rec;
          info_rd_addr = i_cmd_rec;
        end
      end

      // Unlink from the old position
      ST_CMD_READ: begin
        if (cmd_defer) begin
          o_cmd_defer = 1'b1;
        end else if (info_rd_data.linked) begin
          if (prev_rd_data.valid) begin
            next_wr_en   = 1'b1;
            next_wr_addr = prev_rd_data.rec;
            next_wr_data = next_rd_data;
          end else begin
            head_rd_en   = 1'b1;
            head_rd_addr = info_rd_data.haddr;
          end
          if (next_rd_data.valid) begin
            prev_wr_en   = 1'b1;
            prev_wr_addr = next_rd_data.rec;
            prev_wr_data = prev_rd_data;
          end
        end
      end

      ST_UNLINK_HEAD: begin
        head_wr_en = 1'b1;
        head_wr_addr = info_r.haddr;
        head_wr_data = head_rd_data;
        head_wr_data.list[info_r.list] = next_r;
      end

      // New position: the release stage or a wheel list
      ST_PLACE: begin
        if (cmd_r.op == TMR_CANCEL) begin
          info_wr_en = 1'b1;
          info_wr_data = info_r;
          info_wr_data.linked = 1'b0;
        end else if (place_release) begin
          info_wr_en = 1'b1;
          info_wr_data = arm_info(1'b0, '0, 1'b0);
          o_rel_valid = 1'b1;
          o_rel_tick = cmd_r.deadline_us;
          o_rel_bin = frac_bin(cmd_r.deadline_frac_ns);
          o_rel_gen = cmd_r.gen;
          o_rel_inc = cmd_r.inc;
        end else begin
          head_rd_en   = 1'b1;
          head_rd_addr = place_addr;
        end
      end

      ST_CASCADE_PLACE: begin
        if (place_release) begin
          info_wr_en = 1'b1;
          info_wr_data = info_r;
          info_wr_data.linked = 1'b0;
          o_rel_valid = 1'b1;
        end else begin
          head_rd_en   = 1'b1;
          head_rd_addr = place_addr;
        end
      end

      ST_INSERT_READ: begin
        head_wr_en = 1'b1;
        head_wr_addr = dest_addr_r;
        head_wr_data = head_rd_data;
        head_wr_data.alt = !head_rd_data.alt;
        head_wr_data.list[head_rd_data.alt] = '{valid: 1'b1, rec: rec_r};
        next_wr_en = 1'b1;
        next_wr_data = head_rd_data.list[head_rd_data.alt];
        prev_wr_en = 1'b1;
        prev_wr_data = '0;
        info_wr_en = 1'b1;
        info_wr_data = info_r;
        info_wr_data.linked = 1'b1;
        info_wr_data.haddr = dest_addr_r;
        info_wr_data.list = head_rd_data.alt;
      end

      ST_INSERT_LINK: begin
        if (old_head_r.valid) begin
          prev_wr_en   = 1'b1;
          prev_wr_addr = old_head_r.rec;
          prev_wr_data = '{valid: 1'b1, rec: rec_r};
        end
      end

      ST_CASCADE_DETACH: begin
        head_wr_en   = 1'b1;
        head_wr_addr = casc_addr_r;
        head_wr_data = '0;
      end

      ST_WALK_DETACH: begin
        head_wr_en   = 1'b1;
        head_wr_addr = level0_addr(walk_next_r - 1'b1);
        head_wr_data = '0;
      end

      // One record per cycle, alternating lists
      ST_WALK_STEP: begin
        if (walk_cur_r[walk_turn_r].valid) begin
          next_rd_en   = 1'b1;
          info_rd_en   = 1'b1;
          next_rd_addr = walk_cur_r[walk_turn_r].rec;
          info_rd_addr = walk_cur_r[walk_turn_r].rec;
        end
        if (walk_got_r) begin
          info_wr_en = 1'b1;
          info_wr_addr = walk_rec_r;
          info_wr_data = info_rd_data;
          info_wr_data.linked = 1'b0;
          o_rel_valid = 1'b1;
          o_rel_rec = walk_rec_r;
          o_rel_tick = info_rd_data.deadline_us;
          o_rel_bin = info_rd_data.frac_ns[9:4];
          o_rel_gen = info_rd_data.gen;
          o_rel_inc = info_rd_data.inc;
        end
      end

      default: begin
      end
    endcase
  end

  // A record in a detached cascade list, or still waiting in the release stage, waits its turn
  assign cmd_defer = (i_cmd.op == TMR_ARM && i_query_full) ||
      (info_rd_data.linked && casc_active_r && (info_rd_data.haddr == casc_addr_r));

  function automatic logic casc_pick();
    if (!casc_cur_r[casc_turn_r].valid) begin
      return !casc_turn_r;
    end
    return casc_turn_r;
  endfunction

  function automatic logic [5:0] frac_bin(input logic [15:0] frac_ns);
    return (frac_ns > 16'd999) ? 6'd62 : frac_ns[9:4];
  endfunction

  function automatic info_t arm_info(input logic linked, input logic [HEAD_ADDR_W-1:0] haddr,
                                     input logic list);
    info_t info;
    info.linked = linked;
    info.deadline_us = cmd_r.deadline_us;
    info.frac_ns = (cmd_r.deadline_frac_ns > 16'd999) ? 10'd999 : cmd_r.deadline_frac_ns[9:0];
    info.gen = cmd_r.gen;
    info.inc = cmd_r.inc;
    info.haddr = haddr;
    info.list = list;
    return info;
  endfunction

  // Engine sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_SWEEP;
      sweep_r <= '0;
      walk_next_r <= '0;
      casc1_pend_r <= 1'b0;
      casc2_pend_r <= 1'b0;
      casc_active_r <= 1'b0;
      casc_level2_r <= 1'b0;
      casc_turn_r <= 1'b0;
      casc_pref_r <= 1'b0;
      walk_got_r <= 1'b0;
      walk_turn_r <= 1'b0;
    end else begin
      walk_got_r <= 1'b0;

      unique case (state_r)
        ST_SWEEP: begin
          sweep_r <= sweep_r + 1'b1;
          if (int'(sweep_r) == SWEEP_DEPTH - 1) begin
            state_r <= ST_IDLE;
          end
        end

        ST_IDLE: begin
          if (do_walk) begin
            walk_next_r <= walk_next_r + 1'b1;
            state_r <= ST_WALK_HEAD;
          end else if (do_cascade && !casc_active_r) begin
            casc_addr_r <= head_rd_addr;
            casc_level2_r <= casc2_pend_r;
            state_r <= ST_CASCADE_HEAD;
          end else if (do_cascade) begin
            rec_r <= casc_cur_r[casc_pick()].rec;
            casc_list_r <= casc_pick();
            casc_turn_r <= !casc_pick();
            state_r <= ST_CASCADE_READ;
          end else if (do_cmd) begin
            rec_r   <= i_cmd_rec;
            state_r <= ST_CMD_READ;
          end
          if (do_cascade || do_cmd) begin
            casc_pref_r <= do_cmd;
          end
          if (casc_active_r && !casc_lists_valid) begin
            casc_active_r <= 1'b0;
          end
        end

        ST_CMD_READ: begin
          cmd_r  <= i_cmd;
          info_r <= info_rd_data;
          next_r <= next_rd_data;
          prev_r <= prev_rd_data;
          if (cmd_defer) begin
            state_r <= ST_IDLE;
          end else if (info_rd_data.linked && !prev_rd_data.valid) begin
            state_r <= ST_UNLINK_HEAD;
          end else begin
            state_r <= ST_PLACE;
          end
        end

        ST_UNLINK_HEAD: begin
          state_r <= ST_PLACE;
        end

        ST_PLACE: begin
          if (cmd_r.op == TMR_CANCEL || place_release) begin
            state_r <= ST_IDLE;
          end else begin
            info_r <= arm_info(1'b0, '0, 1'b0);
            dest_addr_r <= place_addr;
            state_r <= ST_INSERT_READ;
          end
        end

        ST_INSERT_READ: begin
          old_head_r <= head_rd_data.list[head_rd_data.alt];
          state_r <= ST_INSERT_LINK;
        end

        ST_INSERT_LINK: begin
          state_r <= ST_IDLE;
        end

        ST_CASCADE_HEAD: begin
          state_r <= ST_CASCADE_DETACH;
        end

        ST_CASCADE_DETACH: begin
          casc_cur_r <= head_rd_data.list;
          casc_turn_r <= 1'b0;
          casc_active_r <= 1'b1;
          if (casc_level2_r) begin
            casc2_pend_r <= 1'b0;
          end else begin
            casc1_pend_r <= 1'b0;
          end
          state_r <= ST_IDLE;
        end

        ST_CASCADE_READ: begin
          info_r <= info_rd_data;
          casc_cur_r[casc_list_r] <= next_rd_data;
          state_r <= ST_CASCADE_PLACE;
        end

        ST_CASCADE_PLACE: begin
          if (place_release) begin
            state_r <= ST_IDLE;
          end else begin
            dest_addr_r <= place_addr;
            state_r <= ST_INSERT_READ;
          end
        end

        ST_WALK_HEAD: begin
          state_r <= ST_WALK_DETACH;
        end

        ST_WALK_DETACH: begin
          walk_cur_r <= head_rd_data.list;
          walk_turn_r <= 1'b0;
          state_r <= ST_WALK_STEP;
          // A new revolution needs the next level-1 slot, and every 2048 the next level-2 slot
          if (walk_next_r[SLOT_BITS-1:0] == 11'd1) begin
            casc1_pend_r <= 1'b1;
            if (walk_next_r[21:11] == '1) begin
              casc2_pend_r <= 1'b1;
            end
          end
        end

        ST_WALK_STEP: begin
          if (walk_cur_r[walk_turn_r].valid) begin
            walk_got_r <= 1'b1;
            walk_got_list_r <= walk_turn_r;
            walk_rec_r <= walk_cur_r[walk_turn_r].rec;
          end
          if (walk_got_r) begin
            walk_cur_r[walk_got_list_r] <= next_rd_data;
          end
          walk_turn_r <= !walk_turn_r;
          if (walk_done()) begin
            state_r <= ST_IDLE;
          end
        end

        default: begin
          state_r <= ST_IDLE;
        end
      endcase

    end
  end


  // The walk ends when both lists are empty and no read is outstanding
  function automatic logic walk_done();
    logic [1:0] remaining;
    for (int l = 0; l < 2; l++) begin
      remaining[l] = walk_cur_r[l].valid || (walk_got_r && (walk_got_list_r == l[0]));
    end
    return (remaining == '0) && !(walk_got_r && next_rd_data.valid);
  endfunction

  bmj_ram_1r1w #(
      .WIDTH  ($bits(link_t)),
      .DEPTH  (N_REC),
      .OUT_REG(0)
  ) u_next_ram (
      .i_clk    (i_clk),
      .i_wr_en  (next_wr_en),
      .i_wr_addr(next_wr_addr),
      .i_wr_data(next_wr_data),
      .i_rd_en  (next_rd_en),
      .i_rd_addr(next_rd_addr),
      .o_rd_data(next_rd_data)
  );

  bmj_ram_1r1w #(
      .WIDTH  ($bits(link_t)),
      .DEPTH  (N_REC),
      .OUT_REG(0)
  ) u_prev_ram (
      .i_clk    (i_clk),
      .i_wr_en  (prev_wr_en),
      .i_wr_addr(prev_wr_addr),
      .i_wr_data(prev_wr_data),
      .i_rd_en  (prev_rd_en),
      .i_rd_addr(prev_rd_addr),
      .o_rd_data(prev_rd_data)
  );

  bmj_ram_1r1w #(
      .WIDTH  ($bits(info_t)),
      .DEPTH  (N_REC),
      .OUT_REG(0)
  ) u_info_ram (
      .i_clk    (i_clk),
      .i_wr_en  (info_wr_en),
      .i_wr_addr(info_wr_addr),
      .i_wr_data(info_wr_data),
      .i_rd_en  (info_rd_en),
      .i_rd_addr(info_rd_addr),
      .o_rd_data(info_rd_data)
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
      .i_rd_en  (head_rd_en),
      .i_rd_addr(head_rd_addr),
      .o_rd_data(head_rd_data)
  );

  // Checks
`ifndef SYNTHESIS
  a_walk_not_during_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) do_walk |-> (state_r == ST_IDLE));
  a_release_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rel_valid |-> ((o_rel_tick - i_release_tick) <= 1 || (o_rel_tick - i_release_tick) >= 32'h8000_0000));
  a_one_engine_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({do_walk, do_cascade, do_cmd}));
`endif

endmodule

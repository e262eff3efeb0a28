// S1 update of the transmit scheduler table
//
// We apply one operation to the forwarded entry: a scheduler message, a
// calendar release or the close barrier. Transmit feedback also yields the
// charge of the grant it ends and the wire bytes of that grant's pacing step,
// which S1b multiplies by the rate, and brings the connection's frame size
// for its next bookings. We measure the ideal departure against now for the
// S2 decision.
module bmj_tx_sched_apply
  import bmj_pkg::*;
  import bmj_tx_sched_pkg::*;
#(
    parameter int QUANTUM_BYTES = 1514
) (
    input op_e i_op,
    input src_e i_src,
    input sched_msg_t i_msg,
    input logic [PACE_BYTES_W-1:0] i_msg_wire,
    input entry_t i_cur,
    input pace_ns_t i_now_paced_ns,
    input pace_ns_t i_credit_floor_ns,
    output entry_t o_new,
    output logic [CHARGE_W-1:0] o_charge,
    output logic o_step_valid,
    output logic [PACE_BYTES_W-1:0] o_step_bytes,
    output logic o_flight_end,
    output pace_ns_t o_pace_ahead,
    output pace_ns_t o_pace_credit
);

  localparam int DUPACK_W = $bits(i_cur.ctrl.dupacks);
  localparam int DUPACK_MAX = (1 << DUPACK_W) - 1;

  seq_t advance;
  logic live;
  logic feedback;
  logic changed;
  logic [PACE_BYTES_W-1:0] wire_bytes;
  logic [PACE_RATE_W+PACE_PS_SHIFT-1:0] rate_scaled;

  assign live = i_cur.valid && (i_cur.inc == i_msg.inc);
  assign feedback = (i_src == SRC_TX) && (i_msg.op == SM_LIMIT || i_msg.op == SM_INELIGIBLE);
  assign advance = i_msg.snd_nxt - i_cur.snd_nxt;

  // A data grant is charged what it advanced snd_nxt. One that moved nothing
  // and was not reported ineligible was a retransmission and pays a quantum.
  always_comb begin
    o_charge = '0;
    if (i_op == OP_MSG && live && feedback && i_cur.in_flight && i_cur.flight_data) begin
      if (!advance[31] && advance != '0) begin
        o_charge = (advance[31:CHARGE_W] != '0) ? '1 : advance[CHARGE_W-1:0];
      end else if (i_msg.op == SM_LIMIT) begin
        o_charge = CHARGE_W'(QUANTUM_BYTES);
      end
    end
  end

  // Pacing step of a charged grant: the wire bytes of the frame it built,
  // summed from the feedback's payload and header on the way into S1
  assign wire_bytes = i_msg_wire;

  assign o_step_valid = o_charge != '0 && i_cur.pace_en;
  assign o_step_bytes = wire_bytes;
  // How far the ideal departure lies past now plus the paced lead. An idle
  // connection has no grant out, so no step is added before S2 uses this.
  assign o_pace_ahead = i_cur.pace_ideal[PACE_T_W-1:PACE_FRAC_W] - i_now_paced_ns;
  assign o_pace_credit = i_cur.pace_ideal[PACE_T_W-1:PACE_FRAC_W] - i_credit_floor_ns;
  assign rate_scaled = i_msg.pace_ps_per_byte * (PACE_RATE_W + PACE_PS_SHIFT)'(PACE_PS_TO_Q16);

  always_comb begin
    o_new   = i_cur;
    changed = 1'b0;
    if (i_op == OP_CAL) begin
      o_new.in_cal   = 1'b0;
      o_new.pace_due = i_cur.valid && i_cur.in_cal;
    end else if (i_op == OP_BARRIER) begin
      if (i_cur.inc == i_msg.inc) begin
        o_new.valid = 1'b0;
        o_new.ctrl = '0;
        o_new.rtx_pending = 1'b0;
        o_new.in_flight = 1'b0;
      end
    end else if (i_op == OP_MSG) begin
      if (i_msg.op == SM_INIT) begin
        // List and calendar membership survive a new incarnation, because the
        // old ID may still sit in a list
        o_new = '0;
        o_new.valid = 1'b1;
        o_new.inc = i_msg.inc;
        o_new.snd_limit = i_msg.snd_limit;
        o_new.snd_nxt = i_msg.snd_nxt;
        o_new.queued_end = i_msg.queued_end;
        o_new.epoch = i_msg.epoch;
        o_new.pace_en = i_msg.pace_en;
        o_new.pace_rate = rate_scaled[PACE_PS_SHIFT+:PACE_RATE_W];
        o_new.pace_ideal = {i_now_paced_ns, PACE_FRAC_W'(0)};
        o_new.pace_idle = 1'b1;
        o_new.frame_extra = i_msg.frame_extra;
        o_new.frame_payload = i_msg.frame_payload;
        o_new.in_ctrl_list = i_cur.in_ctrl_list;
        o_new.in_data_list = i_cur.in_data_list;
        o_new.in_cal = i_cur.in_cal;
      end else if (live) begin
        unique case (i_msg.op)
          SM_LIMIT: begin
            o_new.snd_limit = i_msg.snd_limit;
            changed = (i_msg.snd_limit != i_cur.snd_limit);
          end
          SM_QUEUED: begin
            if (seq_lt(i_cur.queued_end, i_msg.queued_end)) begin
              o_new.queued_end = i_msg.queued_end;
              changed = 1'b1;
            end
          end
          SM_CTRL: begin
            // Control bits merge, and the count keeps one frame for each
            // required reply that a full ACK lane handed over
            o_new.ctrl.ack = i_cur.ctrl.ack || i_msg.ctrl.ack;
            o_new.ctrl.wnd_update = i_cur.ctrl.wnd_update || i_msg.ctrl.wnd_update;
            o_new.ctrl.probe = i_cur.ctrl.probe || i_msg.ctrl.probe;
            o_new.ctrl.rst = i_cur.ctrl.rst || i_msg.ctrl.rst;
            o_new.ctrl.syn = i_cur.ctrl.syn || i_msg.ctrl.syn;
            if (int'(i_cur.ctrl.dupacks) + int'(i_msg.ctrl.dupacks) > DUPACK_MAX) begin
              o_new.ctrl.dupacks = DUPACK_W'(DUPACK_MAX);
            end else begin
              o_new.ctrl.dupacks = i_cur.ctrl.dupacks + i_msg.ctrl.dupacks;
            end
          end
          SM_INELIGIBLE: begin
            if (i_msg.queued_end == i_cur.queued_end &&
                i_msg.snd_limit == i_cur.snd_limit && i_msg.epoch == i_cur.epoch) begin
              o_new.blocked = 1'b1;
              o_new.rtx_pending = 1'b0;
            end
          end
          SM_RTX: begin
            o_new.snd_limit = i_msg.snd_limit;
            o_new.epoch = i_msg.epoch;
            o_new.rtx_pending = 1'b1;
            changed = 1'b1;
          end
          SM_RELEASE: begin
            o_new.valid = 1'b0;
            o_new.ctrl = '0;
            o_new.rtx_pending = 1'b0;
            o_new.in_flight = 1'b0;
          end
          default: begin
          end
        endcase

        // Transmit feedback with the next sequence and the control bits it built
        if (feedback) begin
          if (!advance[31]) begin
            o_new.snd_nxt = i_msg.snd_nxt;
          end
          o_new.frame_extra = i_msg.frame_extra;
          o_new.frame_payload = i_msg.frame_payload;
          o_new.in_flight = 1'b0;
          o_new.ctrl.ack = i_cur.ctrl.ack && !i_msg.ctrl.ack;
          o_new.ctrl.wnd_update = i_cur.ctrl.wnd_update && !i_msg.ctrl.wnd_update;
          o_new.ctrl.probe = i_cur.ctrl.probe && !i_msg.ctrl.probe;
          o_new.ctrl.rst = i_cur.ctrl.rst && !i_msg.ctrl.rst;
          o_new.ctrl.syn = i_cur.ctrl.syn && !i_msg.ctrl.syn;
          if (i_cur.ctrl.dupacks > i_msg.ctrl.dupacks) begin
            o_new.ctrl.dupacks = i_cur.ctrl.dupacks - i_msg.ctrl.dupacks;
          end else begin
            o_new.ctrl.dupacks = '0;
          end
        end
        if (changed) begin
          o_new.blocked = 1'b0;
        end
      end
    end
  end

  assign o_flight_end = (i_op == OP_MSG || i_op == OP_BARRIER) && i_cur.in_flight &&
      i_cur.flight_data && !o_new.in_flight;

endmodule

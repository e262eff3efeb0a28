// Types and pacing constants of the transmit scheduler
package bmj_tx_sched_pkg;
  import bmj_pkg::*;

  localparam int DEFICIT_W = 18;
  localparam int CHARGE_W = 16;

  // Pacing time is nanoseconds with a 16-bit fraction, and 40 integer bits as in depart_ns
  localparam int PACE_NS_W = 40;
  localparam int PACE_FRAC_W = 16;
  localparam int PACE_T_W = PACE_NS_W + PACE_FRAC_W;
  localparam int PACE_RATE_W = 32;
  localparam int PACE_BYTES_W = 16;

  // Rate conversion: ns per byte (Q16) = ps per byte * 67,109 / 1,024
  localparam int PACE_PS_TO_Q16 = 67109;
  localparam int PACE_PS_SHIFT = 10;

  // Data segments book and pace their own frame, from the header length and
  // MSS of their connection. A standard frame (1,514 bytes and 24 of FCS,
  // preamble and gap) stands for a control or unpaced frame not yet granted.
  localparam int PACE_FULL_WIRE_BYTES = 1538;
  localparam int PACE_CTRL_WIRE_BYTES = 142;
  localparam int WIRE_EXTRA_BYTES = 24;
  localparam int FRAME_EXTRA_W = 8;
  localparam int FRAME_PAYLOAD_W = 14;

  // Wire time per byte in Q16 ns, rounded up. The large build (256-bit data)
  // drives a 100 Gb/s line at 0.08 ns a byte and the small build (64-bit) a
  // 25 Gb/s line at 0.32 ns a byte.
  localparam int WIRE_Q16_PER_BYTE = 5243;
  localparam int WIRE_Q16_PER_BYTE_SMALL = 20972;

  function automatic int wire_q16_per_byte(input int data_w);
    return (data_w >= 256) ? WIRE_Q16_PER_BYTE : WIRE_Q16_PER_BYTE_SMALL;
  endfunction

  // Paced connections are released and booked this much further ahead than
  // control and unpaced data, more than a standard frame plus a calendar slot
  // and the pop margin, so an unpaced booking never sits on a paced departure
  // (123 ns of frame on the large build, 492 ns on the small one)
  function automatic int pace_paced_extra_ns(input int data_w);
    return (data_w >= 256) ? 192 : 576;
  endfunction

  // A paced grant ahead of the unpaced horizon is booked once the next other
  // frame plus this guard would no longer fit before its ideal departure
  localparam int PACE_GAP_GUARD_NS = 16;

  // Pops continue while the booked end is at most this far past now plus the
  // unpaced lead, which covers the pop-to-booking latency and keeps bookings
  // back to back
  localparam int PACE_OPEN_AHEAD_NS = 32;

  // A control, raw or unpaced request that has waited this long books ahead
  // of paced grants, so paced load at the line rate or above cannot starve
  // the others. Both this and the credit below are eight standard frames at
  // the build's line rate, rounded up (984 ns and 3,936 ns). The bound then
  // gives an unpaced backlog about a ninth of either line beside paced load,
  // and a delayed paced connection can catch up by the same eight frames.
  function automatic int pace_starve_ns(input int data_w);
    return (data_w >= 256) ? 1024 : 4096;
  endfunction

  // A paced connection's ideal departure is kept no further behind now plus
  // the paced lead than this at every grant
  function automatic int pace_credit_ns(input int data_w);
    return (data_w >= 256) ? 1024 : 4096;
  endfunction

  // Paced grants waiting for their booking
  localparam int PACE_GRANT_DEPTH = 8;

  // A booking whose frame has not started this long after its start is given
  // up. Raw frames and frames booked again start no sooner than
  // PACE_REBOOK_AHEAD_NS from now, so the mux sees the booking before it starts.
  localparam int PACE_GIVEUP_NS = 5;
  localparam int PACE_REBOOK_AHEAD_NS = 32;

  // The latest booking's wire time is handed back when its frame starts while
  // the end it was booked behind is at least this far ahead, more than the
  // pick latency and a standard frame
  function automatic int pace_return_ahead_ns(input int data_w);
    return (data_w >= 256) ? 256 : 640;
  endfunction

  typedef logic [PACE_T_W-1:0] pace_t;
  typedef logic [PACE_NS_W-1:0] pace_ns_t;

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
    logic [PACE_RATE_W-1:0] pace_rate;
    pace_t pace_ideal;
    logic pace_idle;
    logic in_cal;
    logic pace_due;
    logic [FRAME_EXTRA_W-1:0] frame_extra;
    logic [FRAME_PAYLOAD_W-1:0] frame_payload;
  } entry_t;

  typedef enum logic [2:0] {
    OP_NONE = 3'd0,
    OP_MSG = 3'd1,
    OP_POP_CTRL = 3'd2,
    OP_POP_DATA = 3'd3,
    OP_BARRIER = 3'd4,
    OP_CAL = 3'd5,
    OP_POP_PACED = 3'd6
  } op_e;

  typedef enum logic [1:0] {
    SRC_RX = 2'd0,
    SRC_TX = 2'd1,
    SRC_BUILD = 2'd2
  } src_e;

  // S1 results on their way to S2, either at once or through S1b
  typedef struct packed {
    entry_t entry;
    logic [CHARGE_W-1:0] charge;
    logic flight_round;
    logic flight_end;
    logic raise;
    logic cal_early;
    logic below_credit;
    pace_ns_t credit_floor;
    logic step_valid;
    logic [PACE_BYTES_W-1:0] step_bytes;
  } s1_result_t;

  // A grant on its way to the reservation stage
  typedef struct packed {
    grant_t grant;
    pace_t ideal;
    logic [PACE_BYTES_W-1:0] wire_bytes;
  } grant_req_t;

endpackage

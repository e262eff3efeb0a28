// SYN and SYN-ACK of the transmit compute (X1): flags and sequence number of
// a requested SYN. A request that arrives after the handshake ended builds
// nothing of its own, unless a simultaneous open still owes its SYN-ACK.
module bmj_tx_compute_syn
  import bmj_pkg::*;
  import bmj_ctx_pkg::*;
(
    input logic i_request,
    input tcp_state_e i_state,
    input logic i_owed,
    input logic i_again,
    input logic i_ecn_ok,
    input seq_t i_snd_una,
    output logic o_syn,
    output tcp_flags_t o_flags,
    output seq_t o_seq,
    output logic o_keep
);

  logic opening;

  assign opening = i_state == TCP_SYN_SENT || i_state == TCP_SYN_RCVD;

  // ECN setup: ECE and CWR in a SYN, ECE alone in a SYN-ACK (RFC 3168 section 6.1.1)
  always_comb begin
    o_syn = i_request && (opening || i_owed);
    o_flags = '0;
    o_flags.syn = 1'b1;
    o_flags.ack = i_state != TCP_SYN_SENT;
    o_flags.ece = i_ecn_ok;
    o_flags.cwr = i_ecn_ok && i_state == TCP_SYN_SENT;
  end

  // The peer's SYN-ACK may establish a simultaneous open before our own
  // SYN-ACK is built, and then SND.UNA already covers the ISS
  assign o_seq  = opening ? i_snd_una : i_snd_una - 1'b1;

  // A SYN-ACK that another must follow leaves the request standing in the
  // scheduler, so a second control grant builds the copy
  assign o_keep = o_syn && i_again && i_state == TCP_SYN_RCVD;

endmodule

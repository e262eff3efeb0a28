// SYN and SYN-ACK of the transmit compute (X1): flags of a requested SYN in
// the synchronizing states. A request that arrives after the handshake ended
// builds nothing of its own.
module bmj_tx_compute_syn
  import bmj_pkg::*;
(
    input logic i_request,
    input tcp_state_e i_state,
    input logic i_ecn_ok,
    output logic o_syn,
    output tcp_flags_t o_flags
);

  // ECN setup: ECE and CWR in a SYN, ECE alone in a SYN-ACK (RFC 3168 section 6.1.1)
  always_comb begin
    o_syn = i_request && (i_state == TCP_SYN_SENT || i_state == TCP_SYN_RCVD);
    o_flags = '0;
    o_flags.syn = 1'b1;
    o_flags.ack = i_state == TCP_SYN_RCVD;
    o_flags.ece = i_ecn_ok;
    o_flags.cwr = i_ecn_ok && i_state == TCP_SYN_SENT;
  end

endmodule

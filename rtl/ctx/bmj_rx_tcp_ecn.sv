// Receive-side ECN state of the receive compute (X1)
//
// We keep one ECE bit per connection in the receive bank. A data segment that
// passes the acceptance checks in a synchronized state counts: for NewReno and
// CUBIC a CE mark sets the bit and a CWR without CE clears it (RFC 3168
// section 6.1.3), and for DCTCP the bit follows the CE mark of every counted
// segment (RFC 8257 section 3.2). A DCTCP change is acknowledged at once, and
// that ACK holds its own state on the transmit side until it has left.
module bmj_rx_tcp_ecn
  import bmj_pkg::*;
  import bmj_ctx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input logic i_ecn_on,
    input cc_algo_e i_algo,
    input tcp_state_e i_state,
    input logic i_acceptable,
    input logic i_paws_fail,
    input logic i_ack_beyond,
    input tcp_flags_t i_flags,
    input logic [15:0] i_payload_len,
    input logic [1:0] i_ip_ecn,
    input logic i_ece,
    output logic o_ece,
    output logic o_ack_now
);

  localparam logic [1:0] IP_ECN_CE = 2'b11;

  logic synchronized;
  logic counted;
  logic marked;

  assign synchronized = i_state inside {TCP_ESTABLISHED, TCP_FIN_WAIT_1, TCP_FIN_WAIT_2,
                                        TCP_CLOSE_WAIT, TCP_CLOSING, TCP_LAST_ACK, TCP_TIME_WAIT};

  // Segments that count: acceptable data past the RST, SYN and ACK checks
  assign counted = i_valid && i_ecn_on && synchronized && i_acceptable && !i_paws_fail &&
      !i_flags.rst && !i_flags.syn && i_flags.ack && !i_ack_beyond && (i_payload_len != '0);
  assign marked = i_ip_ecn == IP_ECN_CE;

  // New ECE state
  always_comb begin
    o_ece = i_ece;
    if (!i_ecn_on) begin
      o_ece = 1'b0;
    end else if (counted) begin
      if (i_algo == CC_DCTCP) begin
        o_ece = marked;
      end else if (marked) begin
        o_ece = 1'b1;
      end else if (i_flags.cwr) begin
        o_ece = 1'b0;
      end
    end
  end

  assign o_ack_now = counted && (i_algo == CC_DCTCP) && (o_ece != i_ece);

`ifndef SYNTHESIS
  a_ece_only_with_ecn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_valid && !i_ecn_on) |-> !o_ece);

  a_change_only_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_valid && i_ecn_on && !counted) |-> (o_ece == i_ece));

  a_dctcp_mirrors_ce :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (counted && i_algo == CC_DCTCP) |-> (o_ece == marked));
`endif

endmodule

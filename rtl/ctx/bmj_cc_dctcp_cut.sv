// DCTCP window after a cut, cwnd × (1 - alpha / 2), formed in X1
//
// We take the top ALPHA_BITS bits of alpha and add the matching right shifts
// of cwnd, so the cut is one tree of adds and bmj_cc can apply it in X2 of the
// ACK that carries ECE. The result is never below the exact window and lies
// above it by less than cwnd / 512 plus ALPHA_BITS bytes.
module bmj_cc_dctcp_cut #(
    localparam int ALPHA_BITS = 8
) (
    input  logic [31:0] i_cwnd,
    input  logic [15:0] i_alpha,
    output logic [31:0] o_window
);

  logic [31:0] cut;

  // Bit 15 - i of alpha weighs 2^-(i + 1), and the cut is half of alpha
  always_comb begin
    cut = '0;
    for (int i = 0; i < ALPHA_BITS; i++) begin
      cut = cut + ((i_cwnd >> (i + 2)) & {32{i_alpha[15-i]}});
    end
  end

  assign o_window = i_cwnd - cut;

endmodule

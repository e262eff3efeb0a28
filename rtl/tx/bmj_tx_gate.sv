// Output gate of the transmit mux
//
// A paced frame may start once the time reaches its computed departure. Any
// other frame may start only if its wire time ends before the next paced
// booking. The verdict is registered, so it is one cycle old when the mux acts
// on it, and GUARD_NS covers that cycle and the mux start-up.
module bmj_tx_gate
#(
    parameter  int GUARD_NS = 8,
    localparam int NS_W     = 40
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [63:0] i_time_ns,
    input logic i_next_resv_valid,
    input logic [NS_W-1:0] i_next_resv_ns,
    input logic i_cand_valid,
    input logic [15:0] i_cand_len,
    input logic i_cand_paced,
    input logic [NS_W-1:0] i_cand_depart_ns,
    output logic o_start_ok
);

  // Wire time at 100 Gb/s in Q16 ns per byte, rounded up
  localparam int WIRE_Q16_PER_BYTE = 5243;
  localparam int WIRE_EXTRA_BYTES = 24;
  localparam int FRAC_W = 16;

  logic [NS_W-1:0] now;
  logic [31:0] wire_q16;
  logic [NS_W-1:0] finish;
  logic [NS_W-1:0] to_depart;
  logic [NS_W-1:0] to_next;

  assign now = i_time_ns[NS_W-1:0];

  // Frame length plus preamble, FCS and gap
  assign wire_q16 = (32'(i_cand_len) + 32'(WIRE_EXTRA_BYTES)) * 32'(WIRE_Q16_PER_BYTE);
  assign finish = now + NS_W'(wire_q16[31:FRAC_W]) + NS_W'(GUARD_NS + 1);

  assign to_depart = i_cand_depart_ns - now;
  assign to_next = i_next_resv_ns - finish;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_start_ok <= 1'b0;
    end else if (!i_cand_valid) begin
      o_start_ok <= 1'b0;
    end else if (i_cand_paced) begin
      o_start_ok <= to_depart[NS_W-1] || (to_depart == '0);
    end else begin
      o_start_ok <= !i_next_resv_valid || !to_next[NS_W-1];
    end
  end

  logic unused_time;
  assign unused_time = ^i_time_ns[63:NS_W];

endmodule

// Output gate of the transmit mux
//
// A paced frame may start once the time reaches its computed departure. Any
// other frame may start only if its wire time, plus GUARD_NS, ends before the
// next paced booking. The wire time takes four stages to work out, so the
// verdict holds only for a candidate presented unchanged for STABLE cycles,
// and the mux keeps its candidate steady while it waits.
module bmj_tx_gate #(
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

  localparam int WIRE_EXTRA_BYTES = 24;
  localparam int WIRE_Q16_PER_BYTE = 5243;
  localparam int FRAC_W = 16;
  localparam int STABLE = 5;
  localparam int STABLE_W = $clog2(STABLE + 1);

  // Wire time rounds up, and the guard is folded into the same add
  localparam logic [31:0] ROUND_GUARD = 32'((1 << FRAC_W) - 1) + (32'(GUARD_NS) << FRAC_W);

  logic [NS_W-1:0] now;

  assign now = i_time_ns[NS_W-1:0];

  // Candidate held steady
  logic cand_valid_r;
  logic [15:0] cand_len_r;
  logic cand_paced_r;
  logic [NS_W-1:0] cand_depart_r;
  logic same;
  logic [STABLE_W-1:0] steady_r;

  assign same = i_cand_valid && cand_valid_r && (i_cand_len == cand_len_r) &&
      (i_cand_paced == cand_paced_r) && (i_cand_depart_ns == cand_depart_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
      steady_r <= '0;
    end else begin
      cand_valid_r <= i_cand_valid;
      if (!same) begin
        steady_r <= '0;
      end else if (int'(steady_r) < STABLE) begin
        steady_r <= steady_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    cand_len_r <= i_cand_len;
    cand_paced_r <= i_cand_paced;
    cand_depart_r <= i_cand_depart_ns;
  end

  // Wire time
  logic [15:0] wire_bytes_r;
  logic [31:0] wire_q16_r;
  logic [15:0] wire_guard_r;
  logic [NS_W-1:0] limit_r;
  logic next_valid_r;

  always_ff @(posedge i_clk) begin
    wire_bytes_r <= cand_len_r + 16'(WIRE_EXTRA_BYTES);
    wire_q16_r <= 32'(wire_bytes_r) * 32'(WIRE_Q16_PER_BYTE);
    wire_guard_r <= 16'((wire_q16_r + ROUND_GUARD) >> FRAC_W);
    limit_r <= i_next_resv_ns - NS_W'(wire_guard_r);
    next_valid_r <= i_next_resv_valid;
  end

  // Verdict
  logic [NS_W-1:0] to_depart;
  logic [NS_W-1:0] to_limit;

  assign to_depart = cand_depart_r - now;
  assign to_limit = limit_r - now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_start_ok <= 1'b0;
    end else if (!same || int'(steady_r) < STABLE) begin
      o_start_ok <= 1'b0;
    end else if (cand_paced_r) begin
      o_start_ok <= to_depart[NS_W-1] || (to_depart == '0);
    end else begin
      o_start_ok <= !next_valid_r || !to_limit[NS_W-1];
    end
  end

  logic unused_time;
  assign unused_time = ^i_time_ns[63:NS_W];

  // Checks
`ifndef SYNTHESIS
  a_ok_needs_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_start_ok |-> cand_valid_r);
`endif

endmodule

// Microsecond count from the nanosecond time input.
// We keep the next tick time and compare it with the input over two cycles,
// then add 1,000 over two more, so the count moves at most once every four
// cycles. A jump of more than about a millisecond is not caught up tick by
// tick: the next tick is set to the new time and the count moves by one.
module bmj_host_usclk (
    input logic i_clk,
    input logic i_rst_n,
    input logic [63:0] i_time_ns,
    output logic [31:0] o_now_us
);

  localparam logic [31:0] NS_PER_US = 32'd1_000;
  localparam int FAR_SHIFT = 20;

  typedef enum logic [1:0] {
    U_START,
    U_COMPARE,
    U_DECIDE,
    U_CARRY
  } us_state_e;

  us_state_e state_r;
  logic [31:0] next_lo_r;
  logic [31:0] next_hi_r;
  logic [32:0] lo_diff_r;
  logic [31:0] time_hi_r;
  logic [63:0] time_r;
  logic carry_r;
  logic [31:0] hi_diff;
  logic due;
  logic far;

  assign hi_diff = time_hi_r - next_hi_r - 32'(lo_diff_r[32]);
  assign due = !hi_diff[31];
  assign far = due && ((hi_diff != '0) || (lo_diff_r[31:FAR_SHIFT] != '0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= U_START;
      o_now_us  <= '0;
      next_lo_r <= '0;
      next_hi_r <= '0;
      carry_r   <= 1'b0;
    end else begin
      unique case (state_r)
        U_START: begin
          next_lo_r <= i_time_ns[31:0];
          next_hi_r <= i_time_ns[63:32];
          state_r   <= U_COMPARE;
        end
        U_COMPARE: state_r <= U_DECIDE;
        U_DECIDE: begin
          state_r <= U_COMPARE;
          if (far) begin
            next_lo_r <= time_r[31:0];
            next_hi_r <= time_r[63:32];
            o_now_us  <= o_now_us + 1'b1;
          end else if (due) begin
            {carry_r, next_lo_r} <= {1'b0, next_lo_r} + {1'b0, NS_PER_US};
            o_now_us <= o_now_us + 1'b1;
            state_r <= U_CARRY;
          end
        end
        U_CARRY: begin
          next_hi_r <= next_hi_r + 32'(carry_r);
          state_r   <= U_COMPARE;
        end
        default:   state_r <= U_START;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    lo_diff_r <= {1'b0, i_time_ns[31:0]} - {1'b0, next_lo_r};
    time_hi_r <= i_time_ns[63:32];
    time_r <= i_time_ns;
  end

  // Checks
`ifndef SYNTHESIS
  // The first cycle after a reset compares with the count the reset cleared,
  // so the step is checked only when the cycle before was out of reset too.
  a_count_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ($past(
      i_rst_n
  ) && (o_now_us != $past(
      o_now_us
  ))) |-> (o_now_us == $past(
      o_now_us
  ) + 1'b1));
`endif

endmodule

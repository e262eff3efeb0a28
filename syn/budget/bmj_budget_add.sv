// One 32-bit add between registers, the reference stage of the timing budget
module bmj_budget_add #(
    parameter int WIDTH = 32
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_a,
    input  logic [WIDTH-1:0] i_b,
    output logic [WIDTH-1:0] o_sum
);

  logic [WIDTH-1:0] a_r;
  logic [WIDTH-1:0] b_r;
  logic [WIDTH-1:0] sum_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_r   <= '0;
      b_r   <= '0;
      sum_r <= '0;
    end else begin
      a_r   <= i_a;
      b_r   <= i_b;
      sum_r <= a_r + b_r;
    end
  end

  assign o_sum = sum_r;

endmodule

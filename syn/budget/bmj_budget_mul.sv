// One 16x16 multiply between registers, the other reference stage of the timing budget
module bmj_budget_mul #(
    parameter int WIDTH = 16
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [  WIDTH-1:0] i_a,
    input  logic [  WIDTH-1:0] i_b,
    output logic [2*WIDTH-1:0] o_product
);

  logic [  WIDTH-1:0] a_r;
  logic [  WIDTH-1:0] b_r;
  logic [2*WIDTH-1:0] product_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_r       <= '0;
      b_r       <= '0;
      product_r <= '0;
    end else begin
      a_r       <= i_a;
      b_r       <= i_b;
      product_r <= a_r * b_r;
    end
  end

  assign o_product = product_r;

endmodule

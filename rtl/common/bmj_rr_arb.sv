// Round-robin arbiter; the pointer moves past the winner when i_advance is set
module bmj_rr_arb #(
    parameter int N = 4,
    localparam int IDX_W = (N <= 1) ? 1 : $clog2(N)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [    N-1:0] i_req,
    input  logic             i_advance,
    output logic             o_valid,
    output logic [    N-1:0] o_grant,
    output logic [IDX_W-1:0] o_grant_idx
);

  logic [N-1:0] mask_r;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  assign masked_req = i_req & mask_r;
  assign masked_grant = masked_req & (~masked_req + 1'b1);
  assign plain_grant = i_req & (~i_req + 1'b1);
  assign o_grant = (masked_req != '0) ? masked_grant : plain_grant;
  assign o_valid = (i_req != '0);

  always_comb begin
    o_grant_idx = '0;
    for (int i = 0; i < N; i++) begin
      if (o_grant[i]) begin
        o_grant_idx = IDX_W'(i);
      end
    end
  end

  // Mask keeps the requesters above the last winner
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '1;
    end else if (i_advance && o_valid) begin
      mask_r <= ~((o_grant << 1) - 1'b1) & ~o_grant;
      if (o_grant[N-1]) begin
        mask_r <= '1;
      end
    end
  end

  // Checks
`ifndef SYNTHESIS
  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
  a_grant_is_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);
`endif

endmodule

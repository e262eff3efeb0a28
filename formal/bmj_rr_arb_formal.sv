// Formal harness for bmj_rr_arb: grant shape and bounded wait
module bmj_rr_arb_formal #(
    parameter int N = 4,
    localparam int IDX_W = (N <= 1) ? 1 : $clog2(N),
    localparam int WAIT_W = $clog2(N + 1)
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic [N-1:0] i_req,
    input logic         i_advance
);

  logic valid;
  logic [N-1:0] grant;
  logic [IDX_W-1:0] grant_idx;
  logic step;

  bmj_rr_arb #(
      .N(N)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_req),
      .i_advance  (i_advance),
      .o_valid    (valid),
      .o_grant    (grant),
      .o_grant_idx(grant_idx)
  );

  assign step = i_advance && valid;

  // Grants to others while an input keeps requesting
  logic [N-1:0][WAIT_W-1:0] wait_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N; i++) begin
      if (!i_rst_n || !i_req[i] || (step && grant[i])) begin
        wait_r[i] <= '0;
      end else if (step) begin
        wait_r[i] <= wait_r[i] + 1'b1;
      end
    end
  end

  // Reset in the first cycle
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  m_reset :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  // Checks for the proof
  f_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant & (grant - 1'b1)) == '0);
  f_grant_is_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant & ~i_req) == '0);
  f_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid == (grant != '0));
  f_idx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !valid || grant[grant_idx]);

  for (genvar i = 0; i < N; i++) begin : g_wait
    f_wait :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_req[i] || (int'(wait_r[i]) < N - 1) || (int'(wait_r[i]) == N - 1 && grant[i]));
    c_wait :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) step && grant[i] && int'(wait_r[i]) == N - 1);
  end

  // Checks for simulation
`ifndef SYNTHESIS
  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid |-> $onehot(grant));
  a_grant_is_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant != '0) |-> ((grant & i_req) == grant));
  a_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !valid |-> (grant == '0));
  a_idx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid |-> grant[grant_idx]);

  for (genvar i = 0; i < N; i++) begin : g_wait_sim
    a_wait :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_req[i] && int'(wait_r[i]) == N - 1) |-> grant[i]);
  end
`endif

endmodule

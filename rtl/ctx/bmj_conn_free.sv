// Context ID free list, filled by a sweep after reset
module bmj_conn_free
  import bmj_pkg::*;
#(
    parameter  int N_CONN     = 8192,
    localparam int ID_W       = width_of(N_CONN),
    localparam int ID_COUNT_W = $clog2(N_CONN + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    output logic o_init_done,
    input logic i_return,
    input logic [ID_W-1:0] i_return_id,
    output logic o_head_valid,
    output logic [ID_W-1:0] o_head,
    input logic i_pop,
    output logic [ID_COUNT_W-1:0] o_count
);

  logic init_r;
  logic [ID_W-1:0] sweep_r;
  logic push;
  logic [ID_W-1:0] push_id;

  assign push = init_r || i_return;
  assign push_id = init_r ? sweep_r : i_return_id;

  bmj_conn_queue #(
      .WIDTH(ID_W),
      .DEPTH(N_CONN)
  ) u_free (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (push),
      .i_push_data (push_id),
      .o_head_valid(o_head_valid),
      .o_head      (o_head),
      .i_pop       (i_pop),
      .o_count     (o_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r  <= 1'b1;
      sweep_r <= '0;
    end else if (init_r) begin
      sweep_r <= sweep_r + 1'b1;
      if (int'(sweep_r) == N_CONN - 1) begin
        init_r <= 1'b0;
      end
    end
  end

  assign o_init_done = !init_r;

  // Checks
`ifndef SYNTHESIS
  a_free_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> (int'(o_count) < N_CONN));
  a_no_return_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_r |-> !i_return);
  a_free_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> (o_count != '0));
  a_no_pop_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_r |-> !i_pop);
`endif

endmodule

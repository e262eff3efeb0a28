// Formal harness for bmj_conn_free: no context ID handed out twice or lost
module bmj_conn_free_formal
  import bmj_pkg::*;
#(
    parameter  int N_CONN     = 4,
    localparam int ID_W       = width_of(N_CONN),
    localparam int ID_COUNT_W = $clog2(N_CONN + 1)
) (
    input logic            i_clk,
    input logic            i_rst_n,
    input logic            i_return,
    input logic [ID_W-1:0] i_return_id,
    input logic            i_pop
);

  logic init_done;
  logic head_valid;
  logic [ID_W-1:0] head;
  logic [ID_COUNT_W-1:0] count;
  logic pop;
  logic give_back;
  logic [N_CONN-1:0] out_r;
  logic [ID_COUNT_W-1:0] out_count;

  // The environment pops only a valid head, and returns only IDs it holds
  assign pop = i_pop && head_valid && init_done;
  assign give_back = i_return && init_done && out_r[i_return_id];

  bmj_conn_free #(
      .N_CONN(N_CONN)
  ) u_free (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_init_done (init_done),
      .i_return    (give_back),
      .i_return_id (i_return_id),
      .o_head_valid(head_valid),
      .o_head      (head),
      .i_pop       (pop),
      .o_count     (count)
  );

  // IDs handed out and not yet returned
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_r <= '0;
    end else begin
      for (int i = 0; i < N_CONN; i++) begin
        if (pop && (int'(head) == i)) begin
          out_r[i] <= 1'b1;
        end else if (give_back && (int'(i_return_id) == i)) begin
          out_r[i] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    out_count = '0;
    for (int i = 0; i < N_CONN; i++) begin
      out_count = out_count + ID_COUNT_W'(out_r[i]);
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
  f_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(head_valid && init_done) || !out_r[head]);
  f_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !head_valid || (int'(head) < N_CONN));
  f_conserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !init_done || (int'(count) + int'(out_count) == N_CONN));

  c_all_out :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) init_done && (out_r == '1));
  c_reissue :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pop && give_back && (out_count == 2));

  // Checks for simulation
`ifndef SYNTHESIS
  a_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (head_valid && init_done) |-> !out_r[head]);
  a_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_valid |-> (int'(head) < N_CONN));
  a_conserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      init_done |-> (int'(count) + int'(out_count) == N_CONN));
`endif

endmodule

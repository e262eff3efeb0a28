// Connection lists of the transmit scheduler: the control list, released paced connections and the two deficit round robin rounds
//
// The data lists hold this round and the next. The next round starts only when
// no connection of the running one is waiting, being popped or holding a grant.
module bmj_tx_sched_round
  import bmj_pkg::*;
#(
    parameter  int N_CONN = 8192,
    localparam int ID_W   = width_of(N_CONN)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [ID_W-1:0] i_push_id,
    input logic i_ctrl_push,
    input logic i_paced_push,
    input logic i_data_push,
    input logic i_data_push_next,
    input logic i_ctrl_pop,
    input logic i_paced_pop,
    input logic i_data_pop,
    input logic i_data_pop_pending,
    input logic i_grant_data,
    input logic i_flight_end,
    input logic i_flight_round,
    output logic o_ctrl_head_valid,
    output logic [ID_W-1:0] o_ctrl_head_id,
    output logic o_paced_head_valid,
    output logic [ID_W-1:0] o_paced_head_id,
    output logic o_data_head_valid,
    output logic [ID_W-1:0] o_data_head_id,
    output logic o_data_waiting,
    output logic o_round
);

  logic ctrl_empty;
  logic round_r;
  logic [1:0] round_push;
  logic [1:0] round_head_valid;
  logic [1:0][ID_W-1:0] round_head_id;
  logic [1:0] round_pop;
  logic [1:0] round_empty;
  logic [1:0][ID_W:0] round_flight_r;
  logic data_from_next;

  bmj_tx_sched_list #(
      .N_CONN(N_CONN)
  ) u_ctrl_list (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_ctrl_push),
      .i_push_id   (i_push_id),
      .o_head_valid(o_ctrl_head_valid),
      .i_pop       (i_ctrl_pop),
      .o_head_id   (o_ctrl_head_id),
      .o_empty     (ctrl_empty)
  );

  // Paced connections the calendar released
  logic paced_empty;

  bmj_tx_sched_list #(
      .N_CONN(N_CONN)
  ) u_paced_list (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_paced_push),
      .i_push_id   (i_push_id),
      .o_head_valid(o_paced_head_valid),
      .i_pop       (i_paced_pop),
      .o_head_id   (o_paced_head_id),
      .o_empty     (paced_empty)
  );

  for (genvar r = 0; r < 2; r++) begin : g_round
    bmj_tx_sched_list #(
        .N_CONN(N_CONN)
    ) u_data_list (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(round_push[r]),
        .i_push_id   (i_push_id),
        .o_head_valid(round_head_valid[r]),
        .i_pop       (round_pop[r]),
        .o_head_id   (round_head_id[r]),
        .o_empty     (round_empty[r])
    );
  end

  // Head of the running round, or of the next one once the running round is done
  assign data_from_next = !round_head_valid[round_r];
  assign o_data_head_valid = round_head_valid[round_r] ||
      (round_head_valid[!round_r] && round_empty[round_r] && !i_data_pop_pending &&
       (round_flight_r[round_r] == '0));
  assign o_data_head_id = data_from_next ? round_head_id[!round_r] : round_head_id[round_r];
  assign o_round = round_r;
  assign o_data_waiting = round_head_valid[0] || round_head_valid[1];

  always_comb begin
    round_pop = '0;
    round_pop[data_from_next?!round_r : round_r] = i_data_pop;
    round_push = '0;
    round_push[i_data_push_next?!round_r : round_r] = i_data_push;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      round_r <= 1'b0;
    end else if (i_data_pop && data_from_next) begin
      round_r <= !round_r;
    end
  end

  // Data grants in flight per round
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      round_flight_r <= '0;
    end else begin
      if (i_grant_data) begin
        round_flight_r[round_r] <= round_flight_r[round_r] + 1'b1;
      end
      if (i_flight_end) begin
        round_flight_r[i_flight_round] <= round_flight_r[i_flight_round] - 1'b1;
      end
    end
  end

  // Checks
`ifndef SYNTHESIS
  a_ctrl_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ctrl_head_valid |-> !ctrl_empty);
  a_paced_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_paced_head_valid |-> !paced_empty);
  a_flight_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flight_end |-> (round_flight_r[i_flight_round] != '0));
`endif

endmodule

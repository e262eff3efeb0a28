// Close barrier of bmj_rx_place
//
// A barrier first lets every placement and post that arrived before it leave
// the ring pipeline, then waits for the write responses of the pieces issued
// so far and for their edge records to reach the edge queue. Only then does it
// run its own ring operation, which drops the remaining buffers, and it is
// acknowledged at once. When the word still owes reports, the ack says so and
// we wait for the connection's closing report, which a ring operation of its
// own queues behind them. A closing report can also come after an ack that
// owed nothing, when bmj_tx_build still owes ABORTED send entries.
module bmj_rx_place_bar
  import bmj_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic          i_barrier_valid,
    input  barrier_req_t  i_barrier,
    output logic          o_barrier_ack,
    output logic          o_barrier_owed,
    input  logic          i_close_valid,
    input  close_report_t i_close,

    input logic i_place_valid,
    input logic i_rxbuf_valid,
    input logic i_place_done,
    input logic i_post_done,
    input logic i_wr_issue,
    input logic i_wrr_valid,
    input logic i_rec_push,
    input logic i_rec_pop,

    output logic          o_op_valid,
    output conn_id_t      o_conn,
    output inc_t          o_inc,
    input  logic          i_op_issue,
    input  logic          i_exec_done,
    input  logic          i_exec_wait,
    output logic          o_close_op_valid,
    output conn_id_t      o_close_conn,
    output close_report_t o_close,
    input  logic          i_close_issue
);

  typedef enum logic [2:0] {
    BAR_IDLE = 3'd0,
    BAR_DRAIN = 3'd1,
    BAR_WRITES = 3'd2,
    BAR_OP = 3'd3,
    BAR_EXEC = 3'd4,
    BAR_HAND = 3'd5
  } bar_state_e;

  bar_state_e state_r;

  // Counts of work in and out, compared at the barrier
  logic [7:0] place_in_cnt_r;
  logic [7:0] place_out_cnt_r;
  logic [7:0] post_in_cnt_r;
  logic [7:0] post_out_cnt_r;
  logic [15:0] pieces_issued_r;
  logic [15:0] pieces_done_r;
  logic [15:0] pieces_target_r;
  logic [7:0] recs_pushed_r;
  logic [7:0] recs_popped_r;
  logic [7:0] recs_target_r;
  logic pieces_met_r;
  logic recs_met_r;
  logic pieces_met;
  logic recs_met;
  logic [7:0] place_target_r;
  logic [7:0] post_target_r;
  logic place_drained_r;
  logic post_drained_r;
  logic place_drained;
  logic post_drained;

  // Placements and posts drain at different times, and later work of other
  // connections keeps both counts moving, so each match is remembered. Each
  // count steps by one, so it cannot pass its target unseen.
  assign place_drained = place_drained_r || (place_out_cnt_r == place_target_r);
  assign post_drained = post_drained_r || (post_out_cnt_r == post_target_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      place_drained_r <= 1'b0;
      post_drained_r  <= 1'b0;
    end else if (state_r == BAR_DRAIN) begin
      place_drained_r <= place_drained;
      post_drained_r  <= post_drained;
    end else begin
      place_drained_r <= 1'b0;
      post_drained_r  <= 1'b0;
    end
  end

  // The last records pop after the last responses, while pieces of a later
  // placement can still be answered, so these two matches are remembered too
  assign pieces_met = pieces_met_r || (pieces_done_r == pieces_target_r);
  assign recs_met = recs_met_r || (recs_popped_r == recs_target_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pieces_met_r <= 1'b0;
      recs_met_r   <= 1'b0;
    end else if (state_r == BAR_WRITES) begin
      pieces_met_r <= pieces_met;
      recs_met_r   <= recs_met;
    end else begin
      pieces_met_r <= 1'b0;
      recs_met_r   <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      place_in_cnt_r  <= '0;
      place_out_cnt_r <= '0;
      post_in_cnt_r   <= '0;
      post_out_cnt_r  <= '0;
      pieces_issued_r <= '0;
      pieces_done_r   <= '0;
      recs_pushed_r   <= '0;
      recs_popped_r   <= '0;
    end else begin
      place_in_cnt_r  <= place_in_cnt_r + 8'(i_place_valid);
      place_out_cnt_r <= place_out_cnt_r + 8'(i_place_done);
      post_in_cnt_r   <= post_in_cnt_r + 8'(i_rxbuf_valid);
      post_out_cnt_r  <= post_out_cnt_r + 8'(i_post_done);
      pieces_issued_r <= pieces_issued_r + 16'(i_wr_issue);
      pieces_done_r   <= pieces_done_r + 16'(i_wrr_valid);
      recs_pushed_r   <= recs_pushed_r + 8'(i_rec_push);
      recs_popped_r   <= recs_popped_r + 8'(i_rec_pop);
    end
  end

  // Sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= BAR_IDLE;
      o_barrier_ack <= 1'b0;
      o_barrier_owed <= 1'b0;
    end else begin
      o_barrier_ack <= 1'b0;
      o_barrier_owed <= 1'b0;
      case (state_r)
        BAR_IDLE: begin
          if (i_barrier_valid) begin
            state_r <= BAR_DRAIN;
          end
        end
        BAR_DRAIN: begin
          if (place_drained && post_drained) begin
            state_r <= BAR_WRITES;
          end
        end
        BAR_WRITES: begin
          if (pieces_met && recs_met) begin
            state_r <= BAR_OP;
          end
        end
        BAR_OP: begin
          if (i_op_issue) begin
            state_r <= BAR_EXEC;
          end
        end
        BAR_EXEC: begin
          if (i_exec_done) begin
            state_r <= i_exec_wait ? BAR_HAND : BAR_IDLE;
            o_barrier_ack <= 1'b1;
            o_barrier_owed <= i_exec_wait;
          end
        end
        BAR_HAND: begin
          if (i_close_valid) begin
            state_r <= BAR_IDLE;
          end
        end
        default: state_r <= BAR_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if ((state_r == BAR_IDLE) && i_barrier_valid) begin
      o_conn <= i_barrier.conn;
      o_inc <= i_barrier.inc;
      place_target_r <= place_in_cnt_r + 8'(i_place_valid);
      post_target_r <= post_in_cnt_r + 8'(i_rxbuf_valid);
    end
    if (state_r == BAR_DRAIN) begin
      pieces_target_r <= pieces_issued_r + 16'(i_wr_issue);
      recs_target_r <= recs_pushed_r + 8'(i_rec_push);
    end
  end

  // The closing report waits for its own ring operation, so the next barrier
  // can start at once
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_close_op_valid <= 1'b0;
    end else if (i_close_valid) begin
      o_close_op_valid <= 1'b1;
    end else if (i_close_issue) begin
      o_close_op_valid <= 1'b0;
    end
    if (i_close_valid) begin
      o_close_conn <= o_conn;
      o_close <= i_close;
    end
  end

  assign o_op_valid = (state_r == BAR_OP);

  // Checks
`ifndef SYNTHESIS
  a_barrier_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_barrier_valid |-> (state_r == BAR_IDLE));
  a_issue_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op_issue |-> o_op_valid);
  a_close_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_close_valid |-> (((state_r == BAR_HAND) || (state_r == BAR_IDLE)) && !o_close_op_valid));
  a_close_issue_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_close_issue |-> o_close_op_valid);
`endif

endmodule

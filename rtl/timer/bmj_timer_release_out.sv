// Expiry output of the timer release stage, with the close barrier's drop
//
// A copy of a connection's closed incarnation is dropped instead of fired.
// Copies popped after the barrier find it in the barrier RAM, which keeps the
// last closed incarnation of each connection, read in the pop cycle. Copies
// already in the output FIFO are compared with the barrier itself at the FIFO
// output, and the barrier is cleared once they have left.
module bmj_timer_release_out
  import bmj_pkg::*;
#(
    parameter  int N_REC   = 16384,
    parameter  int DEPTH   = 4,
    localparam int REC_W   = $clog2(N_REC),
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_sweep_valid,
    input logic [REC_W-1:0] i_sweep_rec,
    input logic i_pop_valid,
    input logic [REC_W-2:0] i_pop_conn,
    input logic i_event_valid,
    input tmr_event_t i_event,
    output logic [COUNT_W-1:0] o_count,
    input logic i_bar_valid,
    input logic [REC_W-2:0] i_bar_conn,
    input logic [INC_W-1:0] i_bar_inc,
    output logic o_bar_clear,
    output logic o_exp_valid,
    input logic i_exp_ready,
    output tmr_event_t o_exp,
    output logic [1:0] o_exp_drop
);

  localparam int BAR_W = 1 + INC_W;

  logic fifo_valid;
  logic fifo_take;
  logic fifo_ready;
  logic [COUNT_W-1:0] fifo_count;
  logic [$bits(tmr_event_t)-1:0] fifo_data;
  logic event_drop;

  bmj_fifo #(
      .WIDTH($bits(tmr_event_t)),
      .DEPTH(DEPTH)
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_event_valid && !event_drop),
      .o_ready(fifo_ready),
      .i_data (i_event),
      .o_valid(fifo_valid),
      .i_ready(fifo_take),
      .o_data (fifo_data),
      .o_count(fifo_count)
  );

  assign o_count = fifo_count;

  // Barrier RAM
  logic bar_wr_en;
  logic [REC_W-2:0] bar_wr_conn;
  logic [BAR_W-1:0] bar_wr_data;
  logic [BAR_W-1:0] bar_rd_data;
  logic [BAR_W-1:0] bar_word;
  logic bar_fwd_r;
  logic [BAR_W-1:0] bar_fwd_data_r;

  assign bar_wr_en   = i_sweep_valid || i_bar_valid;
  assign bar_wr_conn = i_sweep_valid ? i_sweep_rec[REC_W-1:1] : i_bar_conn;
  assign bar_wr_data = i_sweep_valid ? '0 : {1'b1, i_bar_inc};

  bmj_ram_1r1w #(
      .WIDTH  (BAR_W),
      .DEPTH  (N_REC / 2),
      .OUT_REG(0)
  ) u_bar_ram (
      .i_clk    (i_clk),
      .i_wr_en  (bar_wr_en),
      .i_wr_addr(bar_wr_conn),
      .i_wr_data(bar_wr_data),
      .i_rd_en  (i_pop_valid),
      .i_rd_addr(i_pop_conn),
      .o_rd_data(bar_rd_data)
  );

  always_ff @(posedge i_clk) begin
    bar_fwd_r <= bar_wr_en && (bar_wr_conn == i_pop_conn);
    bar_fwd_data_r <= bar_wr_data;
  end

  assign bar_word   = bar_fwd_r ? bar_fwd_data_r : bar_rd_data;
  assign event_drop = bar_word[INC_W] && (bar_word[INC_W-1:0] == i_event.inc);

  // Copies older than the barrier, still in the FIFO
  logic [REC_W-2:0] bar_cur_conn_r;
  logic [INC_W-1:0] bar_cur_inc_r;
  logic [2:0] bar_older_r;
  logic head_drop;
  tmr_event_t fifo_head;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bar_older_r <= '0;
    end else if (i_bar_valid) begin
      bar_older_r <= 3'(fifo_count) + 3'(i_event_valid && !event_drop) - 3'(fifo_take);
    end else if (fifo_take && (bar_older_r != '0)) begin
      bar_older_r <= bar_older_r - 1'b1;
    end
    if (i_bar_valid) begin
      bar_cur_conn_r <= i_bar_conn;
      bar_cur_inc_r  <= i_bar_inc;
    end
  end

  assign fifo_head = tmr_event_t'(fifo_data);
  assign head_drop = fifo_valid && (bar_older_r != '0) &&
      (fifo_head.conn[REC_W-2:0] == bar_cur_conn_r) && (fifo_head.inc == bar_cur_inc_r);
  assign fifo_take = fifo_valid && (i_exp_ready || head_drop);
  assign o_exp_valid = fifo_valid && !head_drop;
  assign o_exp = fifo_head;
  assign o_exp_drop = 2'(i_event_valid && event_drop) + 2'(head_drop);
  assign o_bar_clear = (bar_older_r == '0) && !i_bar_valid;

  // Checks
`ifndef SYNTHESIS
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_event_valid |-> fifo_ready);
  a_out_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_event_valid |-> (int'(fifo_count) < DEPTH));
`endif

endmodule

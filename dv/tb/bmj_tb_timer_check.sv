// Exactly-once check of timer arms and expiries, bound to every bmj_timer instance

module bmj_tb_timer_check
  import bmj_pkg::*;
  import bmj_tb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic o_init_done,
    input logic [TICK_W-1:0] o_now_us,
    input logic i_cmd_valid,
    input tmr_cmd_t i_cmd,
    input logic o_exp_valid,
    input logic i_exp_ready,
    input tmr_event_t o_exp,
    input logic i_barrier_valid,
    input barrier_req_t i_barrier,
    input logic o_barrier_ack
);

  initial timer_watch = new();

  // Commands are taken whenever valid, because the intake never refuses one. The expiry carries the arm's
  // generation and deadline, so it is matched against the arm it answers.
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      timer_watch.clear();
    end else if (o_init_done) begin
      timer_watch.tick_time(o_now_us);
      if (o_exp_valid && i_exp_ready)
        timer_watch.expiry(o_exp.conn, o_exp.which, o_exp.inc, o_exp.gen, o_exp.deadline_us);
      if (i_barrier_valid) timer_watch.barrier(i_barrier.conn, i_barrier.inc);
      if (o_barrier_ack) timer_watch.barrier_ack();
      if (i_cmd_valid) begin
        if (i_cmd.op == TMR_ARM) timer_watch.arm(i_cmd.conn, i_cmd.which, i_cmd.inc, i_cmd.gen, i_cmd.deadline_us);
        else timer_watch.cancel(i_cmd.conn, i_cmd.which);
      end
    end
  end
endmodule

bind bmj_timer bmj_tb_timer_check timer_check (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .o_init_done(o_init_done),
    .o_now_us(o_now_us),
    .i_cmd_valid(i_cmd_valid),
    .i_cmd(i_cmd),
    .o_exp_valid(o_exp_valid),
    .i_exp_ready(i_exp_ready),
    .o_exp(o_exp),
    .i_barrier_valid(i_barrier_valid),
    .i_barrier(i_barrier),
    .o_barrier_ack(o_barrier_ack)
);

// Lookup commands of bmj_conn: inserts from the pipeline first, then the
// release's delete, then a listen command
//
// A command offered and not taken stays offered, so the choice is held until
// the lookup takes it.
module bmj_conn_lookup
  import bmj_pkg::*;
#(
    parameter  int N_PEND  = 8,
    localparam int COUNT_W = $clog2(N_PEND + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_ins_valid,
    input lookup_cmd_t i_ins_cmd,
    output logic o_ins_ready,
    output logic [COUNT_W-1:0] o_ins_count,
    input logic i_want_delete,
    input release_t i_delete,
    output logic o_delete_issue,
    input logic i_want_listen,
    input host_event_t i_listen_ev,
    output logic o_listen_issue,
    output logic o_lookup_valid,
    input logic i_lookup_ready,
    output lookup_cmd_t o_lookup_cmd
);

  // Inserts wait here for the lookup
  logic ins_q_valid;
  lookup_cmd_t ins_q_cmd;
  logic ins_q_pop;

  bmj_fifo #(
      .WIDTH($bits(lookup_cmd_t)),
      .DEPTH(N_PEND)
  ) u_ins (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_ins_valid),
      .o_ready(o_ins_ready),
      .i_data (i_ins_cmd),
      .o_valid(ins_q_valid),
      .i_ready(ins_q_pop),
      .o_data (ins_q_cmd),
      .o_count(o_ins_count)
  );

  // Choice
  logic sel_del;
  logic sel_listen;
  logic hold_r;
  logic held_del_r;
  logic held_listen_r;

  assign sel_del = hold_r ? held_del_r : (!ins_q_valid && i_want_delete);
  assign sel_listen = hold_r ? held_listen_r : (!ins_q_valid && !i_want_delete && i_want_listen);
  assign o_delete_issue = sel_del && i_lookup_ready;
  assign o_listen_issue = sel_listen && i_lookup_ready;
  assign ins_q_pop = !sel_del && !sel_listen && ins_q_valid && i_lookup_ready;
  assign o_lookup_valid = sel_del || sel_listen || ins_q_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= 1'b0;
      held_del_r <= 1'b0;
      held_listen_r <= 1'b0;
    end else begin
      hold_r <= o_lookup_valid && !i_lookup_ready;
      held_del_r <= sel_del;
      held_listen_r <= sel_listen;
    end
  end

  always_comb begin
    o_lookup_cmd = ins_q_cmd;
    if (sel_del) begin
      o_lookup_cmd = '0;
      o_lookup_cmd.op = LK_DELETE;
      o_lookup_cmd.tuple = i_delete.tuple;
      o_lookup_cmd.conn = i_delete.conn;
      o_lookup_cmd.inc = i_delete.inc;
    end else if (sel_listen) begin
      o_lookup_cmd = '0;
      o_lookup_cmd.op = (i_listen_ev.op == OP_LISTEN) ? LK_LISTEN_ADD : LK_LISTEN_DEL;
      o_lookup_cmd.tuple = i_listen_ev.offload.tuple;
    end
  end

  // Checks
`ifndef SYNTHESIS
  a_ins_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ins_valid |-> o_ins_ready);
  a_lookup_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_lookup_valid && !i_lookup_ready) |=> o_lookup_valid);
  a_one_choice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(sel_del && sel_listen));
`endif

endmodule

// Queue of entries held for a full completion list
// The caller tells whether the head's queue pair is full. While it is, the
// head goes to the back of the queue, so one full queue pair never holds the
// entries of another. A push takes the write port ahead of the rotation.
module bmj_held_queue #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_push_data,
    output logic             o_ready,
    output logic             o_valid,
    output logic [WIDTH-1:0] o_head,
    input  logic             i_head_full,
    input  logic             i_pop
);

  logic rotate;

  assign rotate = o_valid && i_head_full && o_ready && !i_push;

  // The queue has a place for every entry its caller can hold, so its count stays open
  /* verilator lint_off PINCONNECTEMPTY */
  bmj_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_push || rotate),
      .o_ready(o_ready),
      .i_data (i_push ? i_push_data : o_head),
      .o_valid(o_valid),
      .i_ready(i_pop || rotate),
      .o_data (o_head),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

`ifndef SYNTHESIS
  a_pop_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> (o_valid && !i_head_full));
`endif

endmodule

// Connection list of the transmit scheduler, a FIFO of IDs kept in RAM
//
// Every connection sits in a list at most once (the caller keeps a membership
// bit), so a RAM of N_CONN entries never overflows. The head is prefetched into
// a small register FIFO so a pop can be taken every cycle.
module bmj_tx_sched_list
  import bmj_pkg::*;
#(
    parameter  int N_CONN = 8192,
    localparam int ID_W   = width_of(N_CONN)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_push_valid,
    input logic [ID_W-1:0] i_push_id,
    output logic o_head_valid,
    input logic i_pop,
    output logic [ID_W-1:0] o_head_id,
    output logic o_empty
);

  localparam int PREFETCH = 4;
  localparam int COUNT_W = width_of(N_CONN + 1);
  localparam int BUF_COUNT_W = $clog2(PREFETCH + 1);

  logic [ID_W-1:0] wr_ptr_r;
  logic [ID_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] ram_count_r;
  logic read_pending_r;
  logic read_issue;
  logic [ID_W-1:0] ram_rd_data;
  logic [BUF_COUNT_W-1:0] buf_count;
  logic buf_in_ready;

  function automatic logic [ID_W-1:0] wrap_inc(input logic [ID_W-1:0] ptr);
    return (int'(ptr) == N_CONN - 1) ? '0 : ptr + 1'b1;
  endfunction

  // Storage
  bmj_ram_1r1w #(
      .WIDTH  (ID_W),
      .DEPTH  (N_CONN),
      .OUT_REG(0)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_push_valid),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(i_push_id),
      .i_rd_en  (read_issue),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(ram_rd_data)
  );

  // A read is issued only when the prefetch buffer has room for it after
  // the read already on its way
  assign read_issue = (ram_count_r != '0) && ((int'(buf_count) + int'(read_pending_r)) < PREFETCH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      ram_count_r <= '0;
      read_pending_r <= 1'b0;
    end else begin
      read_pending_r <= read_issue;
      if (i_push_valid) begin
        wr_ptr_r <= wrap_inc(wr_ptr_r);
      end
      if (read_issue) begin
        rd_ptr_r <= wrap_inc(rd_ptr_r);
      end
      if (i_push_valid && !read_issue) begin
        ram_count_r <= ram_count_r + 1'b1;
      end else if (read_issue && !i_push_valid) begin
        ram_count_r <= ram_count_r - 1'b1;
      end
    end
  end

  // Head prefetch
  bmj_fifo #(
      .WIDTH(ID_W),
      .DEPTH(PREFETCH)
  ) u_prefetch (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(read_pending_r),
      .o_ready(buf_in_ready),
      .i_data (ram_rd_data),
      .o_valid(o_head_valid),
      .i_ready(i_pop),
      .o_data (o_head_id),
      .o_count(buf_count)
  );

  // Entries on their way to the head still count
  assign o_empty = (ram_count_r == '0) && !read_pending_r && !o_head_valid && !i_push_valid;

  // Checks
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push_valid |-> (int'(ram_count_r) + int'(buf_count) + int'(read_pending_r) < N_CONN));
  a_prefetch_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_pending_r |-> buf_in_ready);
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_head_valid);
`endif

endmodule

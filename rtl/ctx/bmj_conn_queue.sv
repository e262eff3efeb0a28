// First-in first-out queue in a RAM, with its head held in a register
module bmj_conn_queue #(
    parameter  int WIDTH   = 16,
    parameter  int DEPTH   = 1024,
    localparam int PTR_W   = (DEPTH <= 1) ? 1 : $clog2(DEPTH),
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_push_data,
    output logic               o_head_valid,
    output logic [  WIDTH-1:0] o_head,
    input  logic               i_pop,
    output logic [COUNT_W-1:0] o_count
);

  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] stored_r;
  logic [COUNT_W-1:0] count_r;
  logic head_valid_r;
  logic [WIDTH-1:0] head_r;
  logic read_pending_r;
  logic read_issue;
  logic [WIDTH-1:0] rd_data;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (int'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  // One read in flight refills the head register
  assign read_issue = (stored_r != '0) && !read_pending_r && (!head_valid_r || i_pop);

  bmj_ram_1r1w #(
      .WIDTH  (WIDTH),
      .DEPTH  (DEPTH),
      .OUT_REG(0)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_push),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(i_push_data),
      .i_rd_en  (read_issue),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(rd_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      stored_r <= '0;
      count_r <= '0;
      head_valid_r <= 1'b0;
      read_pending_r <= 1'b0;
    end else begin
      if (i_push) begin
        wr_ptr_r <= next_ptr(wr_ptr_r);
      end
      if (read_issue) begin
        rd_ptr_r <= next_ptr(rd_ptr_r);
      end
      stored_r <= stored_r + COUNT_W'(i_push) - COUNT_W'(read_issue);
      count_r <= count_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
      read_pending_r <= read_issue;
      if (read_pending_r) begin
        head_valid_r <= 1'b1;
      end else if (i_pop) begin
        head_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_pending_r) begin
      head_r <= rd_data;
    end
  end

  assign o_head_valid = head_valid_r;
  assign o_head = head_r;
  assign o_count = count_r;

  // Checks
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push |-> (int'(count_r) < DEPTH || i_pop));
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> head_valid_r);
`endif

endmodule

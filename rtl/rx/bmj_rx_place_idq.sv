// Connection ID FIFO in RAM for pending receive completions
module bmj_rx_place_idq #(
    parameter  int WIDTH   = 13,
    parameter  int DEPTH   = 8192,
    localparam int PTR_W   = (DEPTH <= 1) ? 1 : $clog2(DEPTH),
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_pop,
    output logic [WIDTH-1:0] o_data
);

  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] stored_r;
  logic read;
  logic read_pending_r;
  logic out_valid_r;
  logic [WIDTH-1:0] ram_data;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (int'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  // An entry becomes readable the cycle after its push, which avoids reading
  // the word being written
  assign read = (stored_r != '0) && !read_pending_r && (!out_valid_r || i_pop);

  bmj_ram_1r1w #(
      .WIDTH  (WIDTH),
      .DEPTH  (DEPTH),
      .OUT_REG(0)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_push),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(i_data),
      .i_rd_en  (read),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(ram_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      stored_r <= '0;
      read_pending_r <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      if (i_push) begin
        wr_ptr_r <= next_ptr(wr_ptr_r);
      end
      if (read) begin
        rd_ptr_r <= next_ptr(rd_ptr_r);
      end
      stored_r <= stored_r + COUNT_W'(i_push) - COUNT_W'(read);
      read_pending_r <= read;
      if (read_pending_r) begin
        out_valid_r <= 1'b1;
      end else if (i_pop) begin
        out_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_pending_r) begin
      o_data <= ram_data;
    end
  end

  assign o_valid = out_valid_r;

  // Checks
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push |-> (int'(stored_r) + int'(out_valid_r) + int'(read_pending_r) < DEPTH + 1));
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid);
  a_no_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_pending_r |-> !out_valid_r);
`endif

endmodule

// Formal harness for bmj_fifo: tagged-token scoreboard
module bmj_fifo_formal #(
    parameter  int DEPTH   = 4,
    parameter  int WIDTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input logic i_ready
);

  logic ready;
  logic valid;
  logic [WIDTH-1:0] data_out;
  logic [COUNT_W-1:0] count;
  logic push;
  logic pop;

  // Tags
  // Every word carries its push number, so a lost, repeated or reordered word
  // shows up as a tag mismatch at the output. The FIFO never looks at its data,
  // which makes a counter as good as free data.
  logic [WIDTH-1:0] in_tag_r;
  logic [WIDTH-1:0] out_tag_r;
  logic [WIDTH-1:0] held;

  bmj_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .o_ready(ready),
      .i_data (in_tag_r),
      .o_valid(valid),
      .i_ready(i_ready),
      .o_data (data_out),
      .o_count(count)
  );

  assign push = i_valid && ready;
  assign pop  = valid && i_ready;
  assign held = in_tag_r - out_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_tag_r  <= '0;
      out_tag_r <= '0;
    end else begin
      if (push) begin
        in_tag_r <= in_tag_r + 1'b1;
      end
      if (pop) begin
        out_tag_r <= out_tag_r + 1'b1;
      end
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
  f_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !pop || (data_out == out_tag_r));
  f_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) WIDTH'(count) == held);
  f_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count) <= DEPTH);
  f_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready == (int'(count) != DEPTH));
  f_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid == (count != '0));

  c_full_pop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !ready && i_valid && pop);
  c_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pop && (out_tag_r == '1));

  // Checks for simulation
`ifndef SYNTHESIS
  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> (data_out == out_tag_r));
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (push && !pop) |=> (count == $past(
      count
  ) + 1'b1));
  a_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_valid && !ready && !pop) |=> (count == $past(
      count
  )) && (in_tag_r == $past(
      in_tag_r
  )));
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !ready |-> (int'(count) == DEPTH));
  a_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (held != '0) |-> valid);
  a_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (int'(count) != DEPTH) |-> ready);
  a_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid |-> (count != '0));
  a_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (count != '0) |-> valid);
`endif

endmodule

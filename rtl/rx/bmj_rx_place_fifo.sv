// Flop FIFO of bmj_rx_place with its head word kept in a register
//
// It behaves as bmj_fifo cycle for cycle, but the head comes from a register
// loaded as the word below it moves up, so the ring pipeline's choice and read
// address see no pointer mux. The head is loaded from the push when the word
// pushed becomes the head at once.
module bmj_rx_place_fifo #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4,
    localparam int PTR_W = (DEPTH <= 1) ? 1 : $clog2(DEPTH),
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    output logic               o_ready,
    input  logic [  WIDTH-1:0] i_data,
    output logic               o_valid,
    input  logic               i_ready,
    output logic [  WIDTH-1:0] o_data,
    output logic [COUNT_W-1:0] o_count
);

  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] below_ptr;
  logic [COUNT_W-1:0] count_r;
  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] head_r;
  logic push;
  logic pop;
  logic push_to_head;
  logic push_below_head;

  assign o_ready = (count_r != COUNT_W'(DEPTH));
  assign o_valid = (count_r != '0);
  assign o_count = count_r;
  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (int'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  assign below_ptr = next_ptr(rd_ptr_r);
  assign push_to_head = push && (count_r == '0);
  assign push_below_head = push && (count_r == COUNT_W'(1));

  // Storage
  always_ff @(posedge i_clk) begin
    if (push) begin
      mem_r[wr_ptr_r] <= i_data;
    end
  end

  // Head word
  always_ff @(posedge i_clk) begin
    if (pop) begin
      head_r <= push_below_head ? i_data : mem_r[below_ptr];
    end else if (push_to_head) begin
      head_r <= i_data;
    end
  end

  assign o_data = head_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r <= '0;
    end else begin
      if (push) begin
        wr_ptr_r <= next_ptr(wr_ptr_r);
      end
      if (pop) begin
        rd_ptr_r <= below_ptr;
      end
      if (push && !pop) begin
        count_r <= count_r + 1'b1;
      end else if (pop && !push) begin
        count_r <= count_r - 1'b1;
      end
    end
  end

  // Checks
`ifndef SYNTHESIS
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) <= DEPTH);
  a_head_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> (head_r == mem_r[rd_ptr_r]));
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && !i_ready) |=> (o_valid && $stable(o_data)));
`endif

endmodule

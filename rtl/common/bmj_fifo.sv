// Synchronous FIFO with valid/ready on both sides
//
// The head word is visible in the cycle after it is pushed. In the ORFS flow a
// FIFO of more than 4,096 bits keeps its words in a bmj_ram_1r1w with staged
// tile inputs and a read latency of two cycles. The first few words sit in a
// small flop queue in front of it, a push goes straight there while the RAM
// holds nothing unread, and the RAM is read ahead whenever the queue has room,
// so the pop never reaches the tile address. With HEAD_REG a flop FIFO keeps
// its head word in a register loaded as the word below it moves up, so the
// reader sees no pointer mux.
module bmj_fifo #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4,
    parameter bit HEAD_REG = 1'b0,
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
  logic [PTR_W-1:0] rd_next;
  logic [COUNT_W-1:0] count_r;
  logic push;
  logic pop;

  assign o_ready = (count_r != COUNT_W'(DEPTH));
  assign o_valid = (count_r != '0);
  assign o_count = count_r;
  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (int'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  assign rd_next = next_ptr(rd_ptr_r);

  // Storage
`ifdef BMJ_RAM_MACROS
  localparam bit IN_RAM = (WIDTH * DEPTH) > 4096;
`else
  localparam bit IN_RAM = 1'b0;
`endif

  if (IN_RAM) begin : g_ram
    // Four slots cover the two-cycle read, the cycle to store it and the pop
    // that frees a slot, which is seen one cycle late
    localparam int AHEAD = 4;
    localparam int SLOT_W = 2;
    localparam int OCC_W = 3;

    logic [WIDTH-1:0] slot_data_r[AHEAD];
    logic [AHEAD-1:0] slot_full_r;
    logic [SLOT_W-1:0] head_r;
    logic [SLOT_W-1:0] tail_r;
    logic [OCC_W-1:0] occupied_r;
    logic [PTR_W-1:0] fetch_ptr_r;
    logic [COUNT_W-1:0] unread_r;
    logic [1:0] back_valid_r;
    logic [SLOT_W-1:0] back_slot_r[2];
    logic direct;
    logic spill;
    logic fetch;
    logic take;
    logic [WIDTH-1:0] ram_data;

    assign direct = push && (unread_r == '0) && (occupied_r != OCC_W'(AHEAD));
    assign spill = push && !direct;
    assign fetch = (unread_r != '0) && (occupied_r != OCC_W'(AHEAD));
    assign take = direct || fetch;

    bmj_ram_1r1w #(
        .WIDTH  (WIDTH),
        .DEPTH  (DEPTH),
        .OUT_REG(1)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (spill),
        .i_wr_addr(wr_ptr_r),
        .i_wr_data(i_data),
        .i_rd_en  (fetch),
        .i_rd_addr(fetch_ptr_r),
        .o_rd_data(ram_data)
    );

    // Slot queue
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        slot_full_r <= '0;
        head_r <= '0;
        tail_r <= '0;
        occupied_r <= '0;
        fetch_ptr_r <= '0;
        unread_r <= '0;
        back_valid_r <= '0;
      end else begin
        if (pop) begin
          slot_full_r[head_r] <= 1'b0;
          head_r <= head_r + 1'b1;
        end
        if (direct) begin
          slot_full_r[tail_r] <= 1'b1;
        end
        if (back_valid_r[1]) begin
          slot_full_r[back_slot_r[1]] <= 1'b1;
        end
        if (take) begin
          tail_r <= tail_r + 1'b1;
          fetch_ptr_r <= next_ptr(fetch_ptr_r);
        end
        occupied_r <= occupied_r + OCC_W'(take) - OCC_W'(pop);
        unread_r <= unread_r + COUNT_W'(spill) - COUNT_W'(fetch);
        back_valid_r <= {back_valid_r[0], fetch};
      end
    end

    always_ff @(posedge i_clk) begin
      back_slot_r[0] <= tail_r;
      back_slot_r[1] <= back_slot_r[0];
      if (direct) begin
        slot_data_r[tail_r] <= i_data;
      end
      if (back_valid_r[1]) begin
        slot_data_r[back_slot_r[1]] <= ram_data;
      end
    end

    assign o_data = slot_data_r[head_r];

`ifndef SYNTHESIS
    a_head_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> slot_full_r[head_r]);
    a_take_one :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(direct && fetch));
`endif
  end else begin : g_array
    logic [WIDTH-1:0] mem_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (push) begin
        mem_r[wr_ptr_r] <= i_data;
      end
    end

    if (HEAD_REG) begin : g_head
      logic [WIDTH-1:0] head_r;
      logic push_to_head;
      logic push_below_head;

      assign push_to_head = push && (count_r == '0);
      assign push_below_head = push && (count_r == COUNT_W'(1));

      // The word pushed is the head at once when the FIFO is empty, or next
      // when the only word left is popped
      always_ff @(posedge i_clk) begin
        if (pop) begin
          head_r <= push_below_head ? i_data : mem_r[rd_next];
        end else if (push_to_head) begin
          head_r <= i_data;
        end
      end

      assign o_data = head_r;

`ifndef SYNTHESIS
      a_head_word :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> (head_r == mem_r[rd_ptr_r]));
`endif
    end else begin : g_read
      assign o_data = mem_r[rd_ptr_r];
    end
  end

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
        rd_ptr_r <= rd_next;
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
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && !i_ready) |=> (o_valid && $stable(o_data)));
  a_in_stable_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_valid && !o_ready) |=> i_valid);
`endif

endmodule

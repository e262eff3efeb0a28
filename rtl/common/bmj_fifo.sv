// Synchronous FIFO with valid/ready on both sides
//
// The head word is visible in the cycle after it is pushed. In the ORFS flow a
// FIFO of more than 4,096 bits keeps its words in a bmj_ram_1r1w, whose read is
// registered, so we read the next head one cycle ahead and forward a word that
// is written to the address being read in the same cycle.
module bmj_fifo #(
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

  // Storage
`ifdef BMJ_RAM_MACROS
  localparam bit IN_RAM = (WIDTH * DEPTH) > 4096;
`else
  localparam bit IN_RAM = 1'b0;
`endif

  if (IN_RAM) begin : g_ram
    logic [PTR_W-1:0] head_ptr;
    logic [WIDTH-1:0] ram_data;
    logic [WIDTH-1:0] bypass_data_r;
    logic bypass_r;

    assign head_ptr = pop ? next_ptr(rd_ptr_r) : rd_ptr_r;

    bmj_ram_1r1w #(
        .WIDTH  (WIDTH),
        .DEPTH  (DEPTH),
        .OUT_REG(0)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (push),
        .i_wr_addr(wr_ptr_r),
        .i_wr_data(i_data),
        .i_rd_en  (1'b1),
        .i_rd_addr(head_ptr),
        .o_rd_data(ram_data)
    );

    always_ff @(posedge i_clk) begin
      bypass_r <= push && (wr_ptr_r == head_ptr);
      bypass_data_r <= i_data;
    end

    assign o_data = bypass_r ? bypass_data_r : ram_data;
  end else begin : g_array
    logic [WIDTH-1:0] mem_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (push) begin
        mem_r[wr_ptr_r] <= i_data;
      end
    end

    assign o_data = mem_r[rd_ptr_r];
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
        rd_ptr_r <= next_ptr(rd_ptr_r);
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

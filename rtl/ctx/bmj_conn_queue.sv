// First-in first-out queue in a RAM, with its first two words held in registers
//
// The RAM registers its inputs, so its tiles see a copy of the read pointer
// per block of tiles instead of the pointer itself, and a read takes two
// cycles. We keep up to two words read ahead, counting reads in flight, so a
// pop every cycle or two never finds the head empty while the RAM holds words.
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

  localparam int AHEAD = 2;

  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] stored_r;
  logic [COUNT_W-1:0] count_r;
  logic [1:0] flight_r;
  logic [AHEAD-1:0] head_valid_r;
  logic [AHEAD-1:0][WIDTH-1:0] head_r;
  logic [AHEAD-1:0] head_valid_nxt;
  logic [AHEAD-1:0][WIDTH-1:0] head_nxt;
  logic [2:0] ahead;
  logic read_issue;
  logic arrive;
  logic [WIDTH-1:0] rd_data;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (int'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  // Words held or in flight, after this cycle's pop
  assign ahead = 3'(head_valid_r[0]) + 3'(head_valid_r[1]) + 3'(flight_r[0]) + 3'(flight_r[1]) -
      3'(i_pop);
  assign read_issue = (stored_r != '0) && (int'(ahead) < AHEAD);
  assign arrive = flight_r[1];

  bmj_ram_1r1w #(
      .WIDTH  (WIDTH),
      .DEPTH  (DEPTH),
      .OUT_REG(1)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_push),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(i_push_data),
      .i_rd_en  (read_issue),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(rd_data)
  );

  // Head registers: a pop shifts, and an arriving word fills the first free one
  always_comb begin
    head_nxt = head_r;
    head_valid_nxt = head_valid_r;
    if (i_pop) begin
      head_nxt[0] = head_r[1];
      head_valid_nxt = {1'b0, head_valid_r[1]};
    end
    if (arrive) begin
      if (!head_valid_nxt[0]) begin
        head_nxt[0] = rd_data;
        head_valid_nxt[0] = 1'b1;
      end else begin
        head_nxt[1] = rd_data;
        head_valid_nxt[1] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      stored_r <= '0;
      count_r <= '0;
      flight_r <= '0;
      head_valid_r <= '0;
    end else begin
      if (i_push) begin
        wr_ptr_r <= next_ptr(wr_ptr_r);
      end
      if (read_issue) begin
        rd_ptr_r <= next_ptr(rd_ptr_r);
      end
      stored_r <= stored_r + COUNT_W'(i_push) - COUNT_W'(read_issue);
      count_r <= count_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
      flight_r <= {flight_r[0], read_issue};
      head_valid_r <= head_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    head_r <= head_nxt;
  end

  assign o_head_valid = head_valid_r[0];
  assign o_head = head_r[0];
  assign o_count = count_r;

  // Checks
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push |-> (int'(count_r) < DEPTH || i_pop));
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> head_valid_r[0]);
  a_head_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_valid_r[1] |-> head_valid_r[0]);
  a_arrival_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arrive |-> !(head_valid_r[1] && !i_pop));
`endif

endmodule

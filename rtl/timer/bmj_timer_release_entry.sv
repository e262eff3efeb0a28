// Entry use of the timer release stage
//
// Each record has two release entries, and an entry is in use while its add
// parity differs from its pop parity. We keep each parity in two RAM copies,
// one read for the record the wheel may add next cycle and one for the record
// it queries, so every parity RAM has exactly one writer and two readers see it.
module bmj_timer_release_entry #(
    parameter  int N_REC = 16384,
    localparam int REC_W = $clog2(N_REC),
    localparam int ENT_W = REC_W + 1,
    localparam int SUBS  = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_sweep_valid,
    input logic [REC_W-1:0] i_sweep_rec,
    input logic [REC_W-1:0] i_next_rec,
    input logic [REC_W-1:0] i_query_rec,
    input logic i_add_valid,
    input logic [ENT_W-1:0] i_add_ent,
    input logic i_add_parity,
    input logic i_pop_valid,
    input logic [ENT_W-1:0] i_pop_ent,
    input logic i_pop_parity,
    output logic [SUBS-1:0] o_next_add_par,
    output logic [SUBS-1:0] o_next_busy,
    output logic [SUBS-1:0] o_query_busy
);

  logic [SUBS-1:0] next_add_par;
  logic [SUBS-1:0] next_add_par_rd;
  logic [SUBS-1:0] next_pop_par;
  logic [SUBS-1:0] next_pop_par_rd;
  logic [SUBS-1:0] query_add_par;
  logic [SUBS-1:0] query_add_par_rd;
  logic [SUBS-1:0] query_pop_par;
  logic [SUBS-1:0] query_pop_par_rd;
  logic [REC_W-1:0] next_rec_r;
  logic [REC_W-1:0] query_rec_r;
  logic add_par_last_r;
  logic [ENT_W-1:0] add_par_ent_r;
  logic add_par_val_r;
  logic pop_par_last_r;
  logic [ENT_W-1:0] pop_par_ent_r;
  logic pop_par_val_r;

  // Parities read a cycle ahead, with last cycle's writes forwarded. A pop
  // clears its entry one cycle late, when the parity it stored is read back.
  always_comb begin
    next_add_par  = next_add_par_rd;
    next_pop_par  = next_pop_par_rd;
    query_add_par = query_add_par_rd;
    query_pop_par = query_pop_par_rd;
    for (int k = 0; k < SUBS; k++) begin
      if (add_par_last_r && (add_par_ent_r == {next_rec_r, k[0]})) begin
        next_add_par[k] = add_par_val_r;
      end
      if (pop_par_last_r && (pop_par_ent_r == {next_rec_r, k[0]})) begin
        next_pop_par[k] = pop_par_val_r;
      end
      if (add_par_last_r && (add_par_ent_r == {query_rec_r, k[0]})) begin
        query_add_par[k] = add_par_val_r;
      end
      if (pop_par_last_r && (pop_par_ent_r == {query_rec_r, k[0]})) begin
        query_pop_par[k] = pop_par_val_r;
      end
    end
    o_next_busy  = next_add_par ^ next_pop_par;
    o_query_busy = query_add_par ^ query_pop_par;
  end

  assign o_next_add_par = next_add_par;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      add_par_last_r <= 1'b0;
      pop_par_last_r <= 1'b0;
    end else begin
      add_par_last_r <= i_add_valid;
      pop_par_last_r <= i_pop_valid;
    end
    next_rec_r <= i_next_rec;
    query_rec_r <= i_query_rec;
    add_par_ent_r <= i_add_ent;
    add_par_val_r <= i_add_parity;
    pop_par_ent_r <= i_pop_ent;
    pop_par_val_r <= i_pop_parity;
  end

  for (genvar k = 0; k < SUBS; k++) begin : g_parity
    logic add_wr_en;
    logic pop_wr_en;
    logic [REC_W-1:0] add_wr_rec;
    logic [REC_W-1:0] pop_wr_rec;
    logic add_wr_par;
    logic pop_wr_par;

    // The sweep clears both parities through the same write ports
    assign add_wr_en  = i_sweep_valid || (i_add_valid && (i_add_ent[0] == k[0]));
    assign add_wr_rec = i_sweep_valid ? i_sweep_rec : i_add_ent[ENT_W-1:1];
    assign add_wr_par = !i_sweep_valid && i_add_parity;
    assign pop_wr_en  = i_sweep_valid || (i_pop_valid && (i_pop_ent[0] == k[0]));
    assign pop_wr_rec = i_sweep_valid ? i_sweep_rec : i_pop_ent[ENT_W-1:1];
    assign pop_wr_par = !i_sweep_valid && i_pop_parity;

    bmj_ram_1r1w #(
        .WIDTH  (1),
        .DEPTH  (N_REC),
        .OUT_REG(0)
    ) u_add_next_ram (
        .i_clk    (i_clk),
        .i_wr_en  (add_wr_en),
        .i_wr_addr(add_wr_rec),
        .i_wr_data(add_wr_par),
        .i_rd_en  (1'b1),
        .i_rd_addr(i_next_rec),
        .o_rd_data(next_add_par_rd[k])
    );

    bmj_ram_1r1w #(
        .WIDTH  (1),
        .DEPTH  (N_REC),
        .OUT_REG(0)
    ) u_add_query_ram (
        .i_clk    (i_clk),
        .i_wr_en  (add_wr_en),
        .i_wr_addr(add_wr_rec),
        .i_wr_data(add_wr_par),
        .i_rd_en  (1'b1),
        .i_rd_addr(i_query_rec),
        .o_rd_data(query_add_par_rd[k])
    );

    bmj_ram_1r1w #(
        .WIDTH  (1),
        .DEPTH  (N_REC),
        .OUT_REG(0)
    ) u_pop_next_ram (
        .i_clk    (i_clk),
        .i_wr_en  (pop_wr_en),
        .i_wr_addr(pop_wr_rec),
        .i_wr_data(pop_wr_par),
        .i_rd_en  (1'b1),
        .i_rd_addr(i_next_rec),
        .o_rd_data(next_pop_par_rd[k])
    );

    bmj_ram_1r1w #(
        .WIDTH  (1),
        .DEPTH  (N_REC),
        .OUT_REG(0)
    ) u_pop_query_ram (
        .i_clk    (i_clk),
        .i_wr_en  (pop_wr_en),
        .i_wr_addr(pop_wr_rec),
        .i_wr_data(pop_wr_par),
        .i_rd_en  (1'b1),
        .i_rd_addr(i_query_rec),
        .o_rd_data(query_pop_par_rd[k])
    );
  end

  // Checks
`ifndef SYNTHESIS
  // The parity read for an add was addressed by its announcement
  a_add_announced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_add_valid |-> (i_add_ent[ENT_W-1:1] == next_rec_r));
`endif

endmodule

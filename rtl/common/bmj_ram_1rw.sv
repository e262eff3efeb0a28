// Single-port RAM wrapper with a behavioural model
module bmj_ram_1rw #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64,
    localparam int ADDR_W = (DEPTH <= 1) ? 1 : $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_wr,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    output logic [ WIDTH-1:0] o_rd_data
);

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rd_data_r;

  // No unit uses this wrapper yet, so it has no macro mapping. Synthesis stops
  // on a large instance rather than building it from flops.
`ifdef BMJ_RAM_MACROS
  if (WIDTH * DEPTH > 4096) begin : g_unmapped
    $error("bmj_ram_1rw has no macro mapping for %0d x %0d", DEPTH, WIDTH);
  end
`endif

  // A write cycle leaves the read register unchanged
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_wr) begin
        mem_r[i_addr] <= i_wr_data;
      end else begin
        rd_data_r <= mem_r[i_addr];
      end
    end
  end

  assign o_rd_data = rd_data_r;

  // Checks
`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> (int'(i_addr) < DEPTH));
`endif

endmodule

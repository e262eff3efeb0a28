// One-read one-write RAM wrapper
//
// Simulation and arrays of up to 4,096 bits use the behavioural array below.
// When BMJ_RAM_MACROS is defined (the ORFS flow) larger arrays are built from
// a grid of ASAP7 fakeregfile tiles, which are the platform's only two-port
// macros. Only the tile row being accessed is enabled, and the read row is
// registered one-hot with the read so that an AND-OR picks the row last read.
module bmj_ram_1r1w #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64,
    parameter int OUT_REG = 1,
    localparam int ADDR_W = (DEPTH <= 1) ? 1 : $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
);

  // A read of the address being written returns the old word. Callers that need
  // the new word forward it themselves.
  logic [WIDTH-1:0] rd_data;

`ifdef BMJ_RAM_MACROS
  localparam bit TILED = (WIDTH * DEPTH) > 4096;
`else
  localparam bit TILED = 1'b0;
`endif

  if (TILED) begin : g_tiles
    // Tile shape
    localparam int TILE_DEPTH = (DEPTH > 64) ? 128 : (DEPTH > 32) ? 64 : 32;
    localparam int TILE_WIDTH = (TILE_DEPTH == 32) ? 46 : 64;
    localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROW_W = (ROWS <= 1) ? 1 : $clog2(ROWS);
    localparam int PAD_WIDTH = COLUMNS * TILE_WIDTH;

    logic [PAD_WIDTH-1:0] wr_data_pad;
    logic [TILE_ADDR_W-1:0] wr_tile_addr;
    logic [TILE_ADDR_W-1:0] rd_tile_addr;
    logic [ROW_W-1:0] wr_row;
    logic [ROW_W-1:0] rd_row;
    logic [ROWS-1:0] rd_rows;
    logic [ROWS-1:0] rd_rows_r;
    logic [PAD_WIDTH-1:0] row_data[ROWS];
    logic [PAD_WIDTH-1:0] rd_data_pad;

    assign wr_data_pad  = PAD_WIDTH'(i_wr_data);
    assign wr_tile_addr = TILE_ADDR_W'(i_wr_addr);
    assign rd_tile_addr = TILE_ADDR_W'(i_rd_addr);

    if (ROWS > 1) begin : g_row_select
      assign wr_row = ROW_W'(i_wr_addr >> TILE_ADDR_W);
      assign rd_row = ROW_W'(i_rd_addr >> TILE_ADDR_W);
    end else begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_rows_r <= rd_rows;
      end
    end

    // Tile grid
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic wr_en;
      logic rd_en;
      assign wr_en = i_wr_en && (wr_row == ROW_W'(row));
      assign rd_en = i_rd_en && (rd_row == ROW_W'(row));
      assign rd_rows[row] = rd_en;

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        localparam int LSB = column * TILE_WIDTH;
        if (TILE_DEPTH == 128) begin : g_128x64
          fakeregfile_128x64 u_tile (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (rd_en),
              .raddr_in (rd_tile_addr),
              .rdata_out(row_data[row][LSB+:TILE_WIDTH]),
              .wen_in   (wr_en),
              .waddr_in (wr_tile_addr),
              .wdata_in (wr_data_pad[LSB+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end else if (TILE_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_tile (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (rd_en),
              .raddr_in (rd_tile_addr),
              .rdata_out(row_data[row][LSB+:TILE_WIDTH]),
              .wen_in   (wr_en),
              .waddr_in (wr_tile_addr),
              .wdata_in (wr_data_pad[LSB+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_tile (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (rd_en),
              .raddr_in (rd_tile_addr),
              .rdata_out(row_data[row][LSB+:TILE_WIDTH]),
              .wen_in   (wr_en),
              .waddr_in (wr_tile_addr),
              .wdata_in (wr_data_pad[LSB+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end
      end
    end

    // Row select
    always_comb begin
      rd_data_pad = '0;
      for (int row = 0; row < ROWS; row++) begin
        rd_data_pad |= row_data[row] & {PAD_WIDTH{rd_rows_r[row]}};
      end
    end

    assign rd_data = WIDTH'(rd_data_pad);
  end else begin : g_array
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem_r[i_wr_addr] <= i_wr_data;
      end
      if (i_rd_en) begin
        rd_data_r <= mem_r[i_rd_addr];
      end
    end

    assign rd_data = rd_data_r;
  end

  if (OUT_REG != 0) begin : g_out_reg
    logic [WIDTH-1:0] out_r;
    always_ff @(posedge i_clk) begin
      out_r <= rd_data;
    end
    assign o_rd_data = out_r;
  end else begin : g_out_comb
    assign o_rd_data = rd_data;
  end

  // Checks
`ifndef SYNTHESIS
  a_wr_addr_range :
  assert property (@(posedge i_clk) i_wr_en |-> (int'(i_wr_addr) < DEPTH));
  a_rd_addr_range :
  assert property (@(posedge i_clk) i_rd_en |-> (int'(i_rd_addr) < DEPTH));
`endif

endmodule

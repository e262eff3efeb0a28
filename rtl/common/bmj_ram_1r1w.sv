// One-read one-write RAM wrapper
//
// Simulation and arrays of up to 4,096 bits use the behavioural array below.
// When BMJ_RAM_MACROS is defined (the ORFS flow) larger arrays are built from
// a grid of ASAP7 fakeregfile tiles, choosing the tile shape that fills at
// least half of its bits with the fewest tiles. Narrow arrays keep a power of
// two of entries in each tile word and write one of them through the tile's
// bit mask. With the output register, that register moves to the tile inputs:
// reads and writes reach the tiles one cycle late from copies kept per block
// of tiles, so the latency and the collision rule stay the same.
module bmj_ram_1r1w #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 64,
    parameter  int OUT_REG = 1,
    localparam int ADDR_W  = (DEPTH <= 1) ? 1 : $clog2(DEPTH)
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

  // Tile shapes as depth and width
  localparam int SHAPES = 3;
  localparam int SHAPE_DEPTH[SHAPES] = '{128, 64, 32};
  localparam int SHAPE_WIDTH[SHAPES] = '{64, 64, 46};

  // Entries per tile word, a power of two so that lanes are address bits
  function automatic int lanes(input int tile_width);
    int count = 1;
    while (2 * count * WIDTH <= tile_width) begin
      count *= 2;
    end
    return count;
  endfunction

  function automatic int tile_count(input int tile_depth, input int tile_width);
    int pack = lanes(tile_width);
    int words = (DEPTH + pack - 1) / pack;
    int columns = (pack > 1) ? 1 : (WIDTH + tile_width - 1) / tile_width;
    return ((words + tile_depth - 1) / tile_depth) * columns;
  endfunction

  // Fewest tiles among the shapes at least half full, then fewest tile bits
  function automatic int pick_shape();
    int best = SHAPES;
    int best_tiles = 0;
    int best_bits = 0;
    int tiles;
    int bits;
    bit fewer;
    for (int shape = 0; shape < SHAPES; shape++) begin
      tiles = tile_count(SHAPE_DEPTH[shape], SHAPE_WIDTH[shape]);
      bits = SHAPE_DEPTH[shape] * SHAPE_WIDTH[shape];
      fewer = (best == SHAPES) || (tiles < best_tiles) || ((tiles == best_tiles) && (bits < best_bits));
      if ((2 * WIDTH * DEPTH >= tiles * bits) && fewer) begin
        best = shape;
        best_tiles = tiles;
        best_bits = bits;
      end
    end
    return best;
  endfunction

  localparam int SHAPE = pick_shape();

`ifdef BMJ_RAM_MACROS
  localparam bit LARGE = (WIDTH * DEPTH) > 4096;
`else
  localparam bit LARGE = 1'b0;
`endif
  localparam bit TILED = LARGE && (SHAPE < SHAPES);

`ifdef BMJ_RAM_LIST
  // Array shapes for the synthesis report
  if (TILED) begin : g_list_tiles
    localparam int TILES = tile_count(SHAPE_DEPTH[SHAPE], SHAPE_WIDTH[SHAPE]);
    localparam int PACK = lanes(SHAPE_WIDTH[SHAPE]);
    $info(
        "ram %m %0d x %0d bits, %0d tiles of %0d x %0d, %0d entries a word",
        DEPTH,
        WIDTH,
        TILES,
        SHAPE_DEPTH[SHAPE],
        SHAPE_WIDTH[SHAPE],
        PACK
    );
  end else if (LARGE) begin : g_list_flops
    $info("ram %m %0d x %0d bits, 0 tiles of 0 x 0, flops", DEPTH, WIDTH);
  end
`endif

  if (TILED) begin : g_tiles
    // Tile shape and packing
    localparam int TILE_DEPTH = SHAPE_DEPTH[SHAPE];
    localparam int TILE_WIDTH = SHAPE_WIDTH[SHAPE];
    localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int PACK = lanes(TILE_WIDTH);
    localparam int PACK_SHIFT = $clog2(PACK);
    localparam int LANE_W = (PACK > 1) ? PACK_SHIFT : 1;
    localparam int WORDS = (DEPTH + PACK - 1) / PACK;
    localparam int ROWS = (WORDS + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COLUMNS = (PACK > 1) ? 1 : (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROW_W = (ROWS <= 1) ? 1 : $clog2(ROWS);
    localparam int PAD_WIDTH = COLUMNS * TILE_WIDTH;

    localparam bit STAGED = OUT_REG != 0;
    localparam int BLOCK_ROWS = 4;
    localparam int BLOCK_COLUMNS = 4;
    localparam int DATA_ROWS = 16;
    localparam int ROW_BLOCKS = (ROWS + BLOCK_ROWS - 1) / BLOCK_ROWS;
    localparam int COLUMN_BLOCKS = (COLUMNS + BLOCK_COLUMNS - 1) / BLOCK_COLUMNS;
    localparam int DATA_GROUPS = (ROWS + DATA_ROWS - 1) / DATA_ROWS;

    // The lanes are constant and unread when entries are not packed, and a
    // packed array without the input stage takes neither padded word
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PAD_WIDTH-1:0] wr_data_pad;
    logic [PAD_WIDTH-1:0] wr_mask_pad;
    logic [LANE_W-1:0] wr_lane;
    logic [LANE_W-1:0] rd_lane;
    logic [LANE_W-1:0] read_lane;
    logic [LANE_W-1:0] rd_lane_r;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [TILE_ADDR_W-1:0] wr_tile_addr;
    logic [TILE_ADDR_W-1:0] rd_tile_addr;
    logic [ROW_W-1:0] wr_row;
    logic [ROW_W-1:0] rd_row;
    logic [ROWS-1:0] wr_rows;
    logic [ROWS-1:0] rd_rows;
    logic [ROWS-1:0] read_rows;
    logic tile_rd;
    logic [ROWS-1:0] rd_rows_r;
    logic [COLUMN_BLOCKS-1:0] tile_wr_en[ROWS];
    logic [COLUMN_BLOCKS-1:0] tile_rd_en[ROWS];
    logic [TILE_ADDR_W-1:0] tile_wr_addr[ROW_BLOCKS][COLUMN_BLOCKS];
    logic [TILE_ADDR_W-1:0] tile_rd_addr[ROW_BLOCKS][COLUMN_BLOCKS];
    logic [PAD_WIDTH-1:0] tile_wr_data[DATA_GROUPS];
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PAD_WIDTH-1:0] tile_wr_mask[DATA_GROUPS];
    /* verilator lint_on UNUSEDSIGNAL */
    logic [PAD_WIDTH-1:0] row_wr_mask[ROWS];
    logic [PAD_WIDTH-1:0] row_data[ROWS];
    logic [PAD_WIDTH-1:0] rd_data_pad;

    // Entry lanes
    if (PACK > 1) begin : g_packed
      assign wr_lane = LANE_W'(i_wr_addr);
      assign rd_lane = LANE_W'(i_rd_addr);
      assign wr_data_pad = PAD_WIDTH'({PACK{i_wr_data}});

      for (genvar lane = 0; lane < PACK; lane++) begin : g_lane
        assign wr_mask_pad[lane*WIDTH+:WIDTH] = {WIDTH{wr_lane == LANE_W'(lane)}};
      end

      if (PAD_WIDTH > PACK * WIDTH) begin : g_mask_pad
        assign wr_mask_pad[PAD_WIDTH-1:PACK*WIDTH] = '0;
      end
    end else begin : g_unpacked
      assign wr_lane = '0;
      assign rd_lane = '0;
      assign wr_data_pad = PAD_WIDTH'(i_wr_data);
      assign wr_mask_pad = '1;
    end

    assign wr_tile_addr = TILE_ADDR_W'(i_wr_addr >> PACK_SHIFT);
    assign rd_tile_addr = TILE_ADDR_W'(i_rd_addr >> PACK_SHIFT);

    if (ROWS > 1) begin : g_row_select
      assign wr_row = ROW_W'(i_wr_addr >> (PACK_SHIFT + TILE_ADDR_W));
      assign rd_row = ROW_W'(i_rd_addr >> (PACK_SHIFT + TILE_ADDR_W));
    end else begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row_enable
      assign wr_rows[row] = i_wr_en && (wr_row == ROW_W'(row));
      assign rd_rows[row] = i_rd_en && (rd_row == ROW_W'(row));
    end

    // Tile inputs, staged per block of tiles or taken as they come
    if (STAGED) begin : g_staged
      logic [ROWS-1:0] rd_rows_stage_r;
      logic [LANE_W-1:0] rd_lane_stage_r;
      logic rd_stage_r;

      always_ff @(posedge i_clk) begin
        rd_rows_stage_r <= rd_rows;
        rd_lane_stage_r <= rd_lane;
        rd_stage_r <= i_rd_en;
      end

      assign read_rows = rd_rows_stage_r;
      assign read_lane = rd_lane_stage_r;
      assign tile_rd   = rd_stage_r;

      // The copies are equal by design, so they are kept from being merged
      for (genvar row = 0; row < ROWS; row++) begin : g_row
        for (genvar block = 0; block < COLUMN_BLOCKS; block++) begin : g_block
          logic wr_en_r;
          logic rd_en_r;

          (* keep *)
          always_ff @(posedge i_clk) begin
            wr_en_r <= wr_rows[row];
            rd_en_r <= rd_rows[row];
          end

          assign tile_wr_en[row][block] = wr_en_r;
          assign tile_rd_en[row][block] = rd_en_r;
        end
      end

      // An address copy loads only when its rows are accessed
      for (genvar row_block = 0; row_block < ROW_BLOCKS; row_block++) begin : g_row_block
        localparam int FIRST = row_block * BLOCK_ROWS;
        localparam int LAST = ((FIRST + BLOCK_ROWS) < ROWS) ? (FIRST + BLOCK_ROWS - 1) : (ROWS - 1);

        for (genvar block = 0; block < COLUMN_BLOCKS; block++) begin : g_block
          logic [TILE_ADDR_W-1:0] wr_addr_r;
          logic [TILE_ADDR_W-1:0] rd_addr_r;

          (* keep *)
          always_ff @(posedge i_clk) begin
            if (wr_rows[LAST:FIRST] != '0) begin
              wr_addr_r <= wr_tile_addr;
            end
            if (rd_rows[LAST:FIRST] != '0) begin
              rd_addr_r <= rd_tile_addr;
            end
          end

          assign tile_wr_addr[row_block][block] = wr_addr_r;
          assign tile_rd_addr[row_block][block] = rd_addr_r;
        end
      end

      for (genvar group = 0; group < DATA_GROUPS; group++) begin : g_data_group
        localparam int FIRST = group * DATA_ROWS;
        localparam int LAST = ((FIRST + DATA_ROWS) < ROWS) ? (FIRST + DATA_ROWS - 1) : (ROWS - 1);
        logic [PAD_WIDTH-1:0] wr_data_r;

        (* keep *)
        always_ff @(posedge i_clk) begin
          if (wr_rows[LAST:FIRST] != '0) begin
            wr_data_r <= wr_data_pad;
          end
        end

        assign tile_wr_data[group] = wr_data_r;

        if (PACK > 1) begin : g_mask
          logic [PAD_WIDTH-1:0] wr_mask_r;

          (* keep *)
          always_ff @(posedge i_clk) begin
            if (wr_rows[LAST:FIRST] != '0) begin
              wr_mask_r <= wr_mask_pad;
            end
          end

          assign tile_wr_mask[group] = wr_mask_r;
        end else begin : g_no_mask
          assign tile_wr_mask[group] = wr_mask_pad;
        end
      end
    end else begin : g_direct
      assign read_rows = rd_rows;
      assign read_lane = rd_lane;
      assign tile_rd   = i_rd_en;

      for (genvar row = 0; row < ROWS; row++) begin : g_row
        assign tile_wr_en[row] = {COLUMN_BLOCKS{wr_rows[row]}};
        assign tile_rd_en[row] = {COLUMN_BLOCKS{rd_rows[row]}};
      end

      for (genvar row_block = 0; row_block < ROW_BLOCKS; row_block++) begin : g_row_block
        for (genvar block = 0; block < COLUMN_BLOCKS; block++) begin : g_block
          assign tile_wr_addr[row_block][block] = wr_tile_addr;
          assign tile_rd_addr[row_block][block] = rd_tile_addr;
        end
      end

      // A packed array gives each group of rows and each lane its own copy of
      // the write data, cleared unless that lane of the group is written, so
      // no data net drives the pins of the whole grid.
      for (genvar group = 0; group < DATA_GROUPS; group++) begin : g_data_group
        if (PACK > 1) begin : g_gated
          localparam int FIRST = group * DATA_ROWS;
          localparam int LAST = ((FIRST + DATA_ROWS) < ROWS) ? (FIRST + DATA_ROWS - 1) : (ROWS - 1);
          logic group_wr;

          assign group_wr = wr_rows[LAST:FIRST] != '0;

          for (genvar lane = 0; lane < PACK; lane++) begin : g_lane
            assign tile_wr_data[group][lane*WIDTH+:WIDTH] =
                i_wr_data & {WIDTH{group_wr && (wr_lane == LANE_W'(lane))}};
          end

          if (PAD_WIDTH > PACK * WIDTH) begin : g_pad
            assign tile_wr_data[group][PAD_WIDTH-1:PACK*WIDTH] = '0;
          end
        end else begin : g_shared
          assign tile_wr_data[group] = wr_data_pad;
        end
        assign tile_wr_mask[group] = wr_mask_pad;
      end
    end

    // Without the input stage, a packed array gates each row's lane mask with
    // that row's write enable. The mask pins then hang on one gate per row and
    // lane instead of on one lane select for the whole grid, whose load before
    // placement was hundreds of tile pins.
    for (genvar row = 0; row < ROWS; row++) begin : g_row_mask
      if (STAGED || (PACK == 1)) begin : g_group
        assign row_wr_mask[row] = tile_wr_mask[row/DATA_ROWS];
      end else begin : g_gated
        for (genvar lane = 0; lane < PACK; lane++) begin : g_lane
          assign row_wr_mask[row][lane*WIDTH+:WIDTH] = {
            WIDTH{wr_rows[row] && (wr_lane == LANE_W'(lane))}
          };
        end

        if (PAD_WIDTH > PACK * WIDTH) begin : g_pad
          assign row_wr_mask[row][PAD_WIDTH-1:PACK*WIDTH] = '0;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (tile_rd) begin
        rd_rows_r <= read_rows;
        rd_lane_r <= read_lane;
      end
    end

    // Tile grid
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      localparam int ROW_BLOCK = row / BLOCK_ROWS;
      localparam int DATA_GROUP = row / DATA_ROWS;

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        localparam int LSB = column * TILE_WIDTH;
        localparam int BLOCK = column / BLOCK_COLUMNS;
        if (TILE_DEPTH == 128) begin : g_128x64
          fakeregfile_128x64 u_tile (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (tile_rd_en[row][BLOCK]),
              .raddr_in (tile_rd_addr[ROW_BLOCK][BLOCK]),
              .rdata_out(row_data[row][LSB+:TILE_WIDTH]),
              .wen_in   (tile_wr_en[row][BLOCK]),
              .waddr_in (tile_wr_addr[ROW_BLOCK][BLOCK]),
              .wdata_in (tile_wr_data[DATA_GROUP][LSB+:TILE_WIDTH]),
              .wmask_in (row_wr_mask[row][LSB+:TILE_WIDTH])
          );
        end else if (TILE_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_tile (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (tile_rd_en[row][BLOCK]),
              .raddr_in (tile_rd_addr[ROW_BLOCK][BLOCK]),
              .rdata_out(row_data[row][LSB+:TILE_WIDTH]),
              .wen_in   (tile_wr_en[row][BLOCK]),
              .waddr_in (tile_wr_addr[ROW_BLOCK][BLOCK]),
              .wdata_in (tile_wr_data[DATA_GROUP][LSB+:TILE_WIDTH]),
              .wmask_in (row_wr_mask[row][LSB+:TILE_WIDTH])
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_tile (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (tile_rd_en[row][BLOCK]),
              .raddr_in (tile_rd_addr[ROW_BLOCK][BLOCK]),
              .rdata_out(row_data[row][LSB+:TILE_WIDTH]),
              .wen_in   (tile_wr_en[row][BLOCK]),
              .waddr_in (tile_wr_addr[ROW_BLOCK][BLOCK]),
              .wdata_in (tile_wr_data[DATA_GROUP][LSB+:TILE_WIDTH]),
              .wmask_in (row_wr_mask[row][LSB+:TILE_WIDTH])
          );
        end
      end
    end

    // Row and lane select
    always_comb begin
      rd_data_pad = '0;
      for (int row = 0; row < ROWS; row++) begin
        rd_data_pad |= row_data[row] & {PAD_WIDTH{rd_rows_r[row]}};
      end
    end

    if (PACK > 1) begin : g_lane_select
      always_comb begin
        rd_data = '0;
        for (int lane = 0; lane < PACK; lane++) begin
          if (rd_lane_r == LANE_W'(lane)) begin
            rd_data = rd_data_pad[lane*WIDTH+:WIDTH];
          end
        end
      end
    end else begin : g_whole_word
      assign rd_data = WIDTH'(rd_data_pad);
    end

    // Tiles must be at least half full
    if (2 * WIDTH * DEPTH < ROWS * COLUMNS * TILE_DEPTH * TILE_WIDTH) begin : g_fill_check
      $error("bmj_ram_1r1w: %0d x %0d fills less than half of its tiles", DEPTH, WIDTH);
    end
  end else if (LARGE) begin : g_flops
    // No tile shape is half full, so the words are kept in flops. A packed
    // array keeps the flow from inferring a memory, which it would refuse.
    logic [DEPTH-1:0][WIDTH-1:0] mem_r;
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

  if ((OUT_REG != 0) && !TILED) begin : g_out_reg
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

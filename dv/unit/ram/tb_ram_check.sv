// One bmj_ram_1r1w against a shadow array, with read and write addresses that often collide
module tb_ram_check #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 64,
    parameter  int OUT_REG = 0,
    localparam int ADDR_W  = (DEPTH <= 1) ? 1 : $clog2(DEPTH)
) (
    input  logic i_clk,
    input  logic i_run,
    output int   o_errors,
    output int   o_checks
);

  logic wr_en;
  logic rd_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ADDR_W-1:0] rd_addr;
  logic [WIDTH-1:0] wr_data;
  logic [WIDTH-1:0] rd_data;

  bmj_ram_1r1w #(
      .WIDTH  (WIDTH),
      .DEPTH  (DEPTH),
      .OUT_REG(OUT_REG)
  ) dut (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data)
  );

  // Reference model
  logic [WIDTH-1:0] shadow[DEPTH];
  logic [WIDTH-1:0] expect_read;
  logic [WIDTH-1:0] expect_out;
  bit read_seen;
  bit out_seen;
  int fill_index;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  initial begin
    o_errors = 0;
    o_checks = 0;
    read_seen = 0;
    out_seen = 0;
    fill_index = 0;
    wr_en = 0;
    rd_en = 0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
  end

  always @(posedge i_clk) begin
    // Compare what the DUT shows in this cycle
    if (OUT_REG != 0 ? out_seen : read_seen) begin
      o_checks++;
      if (rd_data !== (OUT_REG != 0 ? expect_out : expect_read)) begin
        o_errors++;
        if (o_errors <= 5) begin
          $display("ram %0dx%0d out_reg %0d: got %h expected %h", DEPTH, WIDTH, OUT_REG, rd_data,
                   (OUT_REG != 0) ? expect_out : expect_read);
        end
      end
    end

    // Model the edge, read before write
    expect_out <= expect_read;
    out_seen   <= read_seen;
    if (rd_en) begin
      expect_read <= shadow[rd_addr];
      read_seen   <= 1;
    end
    if (wr_en) begin
      shadow[wr_addr] <= wr_data;
    end

    // Next stimulus, writing every address once before the random phase
    if (fill_index < DEPTH) begin
      wr_en <= 1;
      rd_en <= 0;
      wr_addr <= ADDR_W'(fill_index);
      fill_index <= fill_index + 1;
    end else begin
      wr_en   <= i_run && ($urandom_range(3) != 0);
      rd_en   <= i_run && ($urandom_range(3) != 0);
      wr_addr <= ADDR_W'($urandom_range(DEPTH - 1));
      rd_addr <= ADDR_W'($urandom_range(DEPTH - 1));
    end
    wr_data <= random_word();
  end

  // Collisions: a quarter of the cycles read the address being written, and
  // an eighth read its neighbour, which shares a tile word when entries are packed
  always @(negedge i_clk) begin
    int pick;
    pick = $urandom_range(7);
    if (pick < 2) begin
      rd_addr <= wr_addr;
    end else if ((pick == 2) && (int'(wr_addr ^ 1) < DEPTH)) begin
      rd_addr <= wr_addr ^ 1;
    end
  end

endmodule

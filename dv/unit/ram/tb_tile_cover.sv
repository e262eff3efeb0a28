// Monitor bound to one fakeregfile tile: bits written, read, and writes beside a read of their word
module tb_tile_cover #(
    parameter int ADDR_W = 7,
    parameter int WIDTH  = 64
) (
    input logic              i_clk,
    input logic              i_rd_en,
    input logic [ADDR_W-1:0] i_rd_addr,
    input logic              i_wr_en,
    input logic [ADDR_W-1:0] i_wr_addr,
    input logic [ WIDTH-1:0] i_wr_mask
);

  int index;
  bit written = 1'b0;
  bit read = 1'b0;
  bit collision = 1'b0;
  bit masked_collision = 1'b0;
  logic [WIDTH-1:0] wr_bits = '0;

  initial begin
    index = tb_tile_cover_pkg::add_tile($sformatf("%m"), WIDTH);
  end

  // The package is written only when something new is seen
  always @(posedge i_clk) begin
    if (i_wr_en && (!written || ((wr_bits | i_wr_mask) != wr_bits))) begin
      written = 1'b1;
      wr_bits = wr_bits | i_wr_mask;
      tb_tile_cover_pkg::tiles[index].written = 1'b1;
      tb_tile_cover_pkg::tiles[index].wr_bits = 64'(wr_bits);
    end
    if (i_rd_en && !read) begin
      read = 1'b1;
      tb_tile_cover_pkg::tiles[index].read = 1'b1;
    end
    if (i_wr_en && i_rd_en && (i_wr_addr == i_rd_addr)) begin
      if (!collision) begin
        collision = 1'b1;
        tb_tile_cover_pkg::tiles[index].collision = 1'b1;
      end
      if ((i_wr_mask != '1) && !masked_collision) begin
        masked_collision = 1'b1;
        tb_tile_cover_pkg::tiles[index].masked_collision = 1'b1;
      end
    end
  end

endmodule

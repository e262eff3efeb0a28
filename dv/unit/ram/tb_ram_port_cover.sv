// Monitor bound to one bmj_ram_1r1w: the low address bits it writes and reads, from which the lanes follow
module tb_ram_port_cover #(
    parameter int WIDTH  = 1,
    parameter int ADDR_W = 1
) (
    input logic              i_clk,
    input logic              i_wr_en,
    input logic [ADDR_W-1:0] i_wr_addr,
    input logic              i_rd_en,
    input logic [ADDR_W-1:0] i_rd_addr
);

  string ram;
  logic [63:0] wr_residues = '0;
  logic [63:0] rd_residues = '0;
  logic [5:0] wr_low;
  logic [5:0] rd_low;

  initial begin
    ram = tb_tile_cover_pkg::add_port($sformatf("%m"), WIDTH);
  end

  assign wr_low = 6'(i_wr_addr);
  assign rd_low = 6'(i_rd_addr);

  always @(posedge i_clk) begin
    if (i_wr_en && !wr_residues[wr_low]) begin
      wr_residues[wr_low] = 1'b1;
      tb_tile_cover_pkg::ports[ram].wr_residues = wr_residues;
    end
    if (i_rd_en && !rd_residues[rd_low]) begin
      rd_residues[rd_low] = 1'b1;
      tb_tile_cover_pkg::ports[ram].rd_residues = rd_residues;
    end
  end

endmodule

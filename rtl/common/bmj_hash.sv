// Lookup hash: CRC-32C of the 4-tuple from a per-way seed, folded to OUT_W bits
module bmj_hash #(
    parameter int OUT_W = 11,
    parameter logic [31:0] SEED = 32'hFFFF_FFFF
) (
    input  bmj_pkg::tuple_t         i_key,
    output logic            [OUT_W-1:0] o_hash
);

  localparam logic [31:0] POLY = 32'h1EDC_6F41;
  localparam int KEY_W = $bits(bmj_pkg::tuple_t);

  logic [31:0] crc;
  logic [KEY_W-1:0] key_bits;

  assign key_bits = i_key;

  // Unrolled into an XOR network of the key bits
  always_comb begin
    crc = SEED;
    for (int i = KEY_W - 1; i >= 0; i--) begin
      crc = {crc[30:0], 1'b0} ^ ((crc[31] ^ key_bits[i]) ? POLY : 32'd0);
    end
  end

  assign o_hash = crc[OUT_W-1:0] ^ crc[31:32-OUT_W];

endmodule

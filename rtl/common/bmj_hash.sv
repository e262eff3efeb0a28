// Tuple hash: CRC-32C from SEED of the tuple rotated left by ROTATE bits, folded to OUT_W bits
module bmj_hash #(
    parameter int OUT_W = 11,
    parameter logic [31:0] SEED = 32'hFFFF_FFFF,
    parameter int ROTATE = 0
) (
    input  bmj_pkg::tuple_t             i_key,
    output logic            [OUT_W-1:0] o_hash
);

  localparam logic [31:0] POLY = 32'h1EDC_6F41;
  localparam int KEY_W = $bits(bmj_pkg::tuple_t);
  typedef logic [KEY_W-1:0] key_t;
  typedef logic [31:0][KEY_W-1:0] masks_t;

  function automatic logic [31:0] crc_of(input key_t bits, input logic [31:0] seed);
    logic [31:0] crc;
    crc = seed;
    for (int i = KEY_W - 1; i >= 0; i--) begin
      crc = {crc[30:0], 1'b0} ^ ((crc[31] ^ bits[i]) ? POLY : 32'd0);
    end
    return crc;
  endfunction

  function automatic masks_t masks_of();
    masks_t masks;
    logic [31:0] column;
    for (int i = 0; i < KEY_W; i++) begin
      column = crc_of(key_t'(1) << ((i + ROTATE) % KEY_W), 32'd0);
      for (int b = 0; b < 32; b++) begin
        masks[b][i] = column[b];
      end
    end
    return masks;
  endfunction

  // The CRC is linear in the key, so every bit is a constant from the seed
  // XOR the parity of a fixed set of key bits. Written this way synthesis
  // builds balanced parity trees instead of a 289-step chain.
  localparam logic [31:0] SEED_CRC = crc_of('0, SEED);
  localparam masks_t MASKS = masks_of();

  logic [31:0] crc;
  key_t key_bits;

  assign key_bits = i_key;

  always_comb begin
    for (int b = 0; b < 32; b++) begin
      crc[b] = SEED_CRC[b] ^ (^(key_bits & MASKS[b]));
    end
  end

  assign o_hash = crc[OUT_W-1:0] ^ crc[31:32-OUT_W];

endmodule

// Two-stage ones'-complement adder tree over one data beat
//
// The tree adds the beat's 16-bit words in ordinary binary with wide sums and
// leaves the end-around carries to the caller's fold, which keeps each stage to
// one short add at the target clock. Lanes whose tkeep bytes are clear add zero.
module bmj_csum_tree #(
    parameter int DATA_W = 256,
    localparam int WORDS = DATA_W / 16,
    localparam int GROUP = (WORDS >= 4) ? 4 : WORDS,
    localparam int GROUPS = WORDS / GROUP,
    localparam int SUM_W = 16 + $clog2(WORDS) + 1
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_valid,
    input  logic [  DATA_W-1:0] i_data,
    input  logic [DATA_W/8-1:0] i_keep,
    output logic                o_valid,
    output logic [   SUM_W-1:0] o_sum
);

  logic [GROUPS-1:0][SUM_W-1:0] group_sum_nxt;
  logic [GROUPS-1:0][SUM_W-1:0] group_sum_r;
  logic [SUM_W-1:0] total_nxt;
  logic valid_r;
  logic valid_out_r;
  logic [SUM_W-1:0] sum_r;

  // Words in network byte order: byte 0 of the beat is the high byte of word 0
  function automatic logic [15:0] word_at(input logic [DATA_W-1:0] data,
                                         input logic [DATA_W/8-1:0] keep, input int index);
    logic [7:0] high_byte;
    logic [7:0] low_byte;
    high_byte = keep[2*index] ? data[16*index+:8] : 8'd0;
    low_byte = keep[2*index+1] ? data[16*index+8+:8] : 8'd0;
    return {high_byte, low_byte};
  endfunction

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_sum_nxt[g] = '0;
      for (int w = 0; w < GROUP; w++) begin
        group_sum_nxt[g] = group_sum_nxt[g] + SUM_W'(word_at(i_data, i_keep, g * GROUP + w));
      end
    end
  end

  always_comb begin
    total_nxt = '0;
    for (int g = 0; g < GROUPS; g++) begin
      total_nxt = total_nxt + group_sum_r[g];
    end
  end

  always_ff @(posedge i_clk) begin
    group_sum_r <= group_sum_nxt;
    sum_r <= total_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      valid_out_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
      valid_out_r <= valid_r;
    end
  end

  assign o_valid = valid_out_r;
  assign o_sum = sum_r;

  // Checks
`ifndef SYNTHESIS
  a_words_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (WORDS % GROUP) == 0);
`endif

endmodule

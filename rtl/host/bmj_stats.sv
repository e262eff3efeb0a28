// Global statistics counters
//
// Every counter is 64 bits, kept as two 32-bit halves so that no stage holds more
// than one 32-bit add. The low half adds the cycle's amount and registers its
// carry, and the high half takes that carry one cycle later. A read picks both
// halves and the pending carry in the same cycle and adds the carry on the way
// out, so the two halves always belong to one value.
module bmj_stats
  import bmj_pkg::*;
#(
    parameter int DATA_W = 256
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [N_STATS-1:0] i_inc,
    input logic i_rx_beat,
    input logic [DATA_W/8-1:0] i_rx_keep,
    input logic i_tx_beat,
    input logic [DATA_W/8-1:0] i_tx_keep,
    input logic i_alloc_valid,
    input logic i_release_valid,
    input logic i_state_valid,
    input cpl_req_t i_state,
    input logic [STAT_INDEX_W-1:0] i_rd_idx,
    output logic [63:0] o_rd_value
);

  localparam int BYTES = DATA_W / 8;
  localparam int AMOUNT_W = $clog2(BYTES + 1);

  // Bytes of one beat
  function automatic logic [AMOUNT_W-1:0] count_bytes(input logic [BYTES-1:0] keep);
    logic [AMOUNT_W-1:0] total;
    total = '0;
    for (int lane = 0; lane < BYTES; lane++) begin
      total = total + AMOUNT_W'(keep[lane]);
    end
    return total;
  endfunction

  // Amounts for this cycle, registered so the sources see only a flop input
  logic [N_STATS-1:0][AMOUNT_W-1:0] amount_nxt;
  logic [N_STATS-1:0][AMOUNT_W-1:0] amount_r;
  logic conn_reset;
  logic conn_timeout;

  assign conn_reset = i_state_valid && (i_state.kind == CQ_STATE) && (i_state.status == ST_RESET);
  assign conn_timeout = i_state_valid && (i_state.kind == CQ_STATE) &&
      (i_state.status == ST_TIMEOUT);

  always_comb begin
    for (int i = 0; i < N_STATS; i++) begin
      amount_nxt[i] = AMOUNT_W'(i_inc[i]);
    end
    amount_nxt[STAT_RX_BYTES] = i_rx_beat ? count_bytes(i_rx_keep) : '0;
    amount_nxt[STAT_TX_BYTES] = i_tx_beat ? count_bytes(i_tx_keep) : '0;
    amount_nxt[STAT_CONN_OPENED] = AMOUNT_W'(i_inc[STAT_CONN_OPENED] || i_alloc_valid);
    amount_nxt[STAT_CONN_CLOSED] = AMOUNT_W'(i_inc[STAT_CONN_CLOSED] || i_release_valid);
    amount_nxt[STAT_CONN_RESET] = AMOUNT_W'(i_inc[STAT_CONN_RESET] || conn_reset);
    amount_nxt[STAT_CONN_TIMEOUT] = AMOUNT_W'(i_inc[STAT_CONN_TIMEOUT] || conn_timeout);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      amount_r <= '0;
    end else begin
      amount_r <= amount_nxt;
    end
  end

  // Split counters
  logic [N_STATS-1:0][31:0] low_r;
  logic [N_STATS-1:0][31:0] high_r;
  logic [N_STATS-1:0] carry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_r   <= '0;
      high_r  <= '0;
      carry_r <= '0;
    end else begin
      for (int i = 0; i < N_STATS; i++) begin
        {carry_r[i], low_r[i]} <= {1'b0, low_r[i]} + 33'(amount_r[i]);
        high_r[i] <= high_r[i] + 32'(carry_r[i]);
      end
    end
  end

  // Read: select and add the pending carry into a register
  logic [31:0] rd_low_r;
  logic [31:0] rd_high_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_low_r  <= '0;
      rd_high_r <= '0;
    end else if (int'(i_rd_idx) < N_STATS) begin
      rd_low_r  <= low_r[i_rd_idx];
      rd_high_r <= high_r[i_rd_idx] + 32'(carry_r[i_rd_idx]);
    end else begin
      rd_low_r  <= '0;
      rd_high_r <= '0;
    end
  end

  assign o_rd_value = {rd_high_r, rd_low_r};

  // Checks
`ifndef SYNTHESIS
  // A low half wraps at most once in 2^32 / BYTES cycles
  for (genvar i = 0; i < N_STATS; i++) begin : g_checks
    a_carry_single :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) carry_r[i] |=> !carry_r[i]);
    a_amount_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(amount_r[i]) <= BYTES);
  end
  a_no_unit_drives_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_inc[STAT_RX_BYTES] || i_inc[STAT_TX_BYTES]));
`endif

endmodule

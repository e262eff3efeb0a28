// Testbench for bmj_rx_tcp_ecn against a model of the receiver rules
module tb_rx_tcp_ecn
  import bmj_pkg::*;
  import bmj_ctx_pkg::*;
;

  localparam int NC = 8;
  localparam int STEPS = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic valid;
  logic ecn_on;
  cc_algo_e algo;
  tcp_state_e state;
  logic acceptable;
  logic paws_fail;
  logic ack_beyond;
  tcp_flags_t flags;
  logic [15:0] payload_len;
  logic [1:0] ip_ecn;
  logic ece;
  logic ece_nxt;
  logic ack_now;

  bmj_rx_tcp_ecn dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_valid      (valid),
      .i_ecn_on     (ecn_on),
      .i_algo       (algo),
      .i_state      (state),
      .i_acceptable (acceptable),
      .i_paws_fail  (paws_fail),
      .i_ack_beyond (ack_beyond),
      .i_flags      (flags),
      .i_payload_len(payload_len),
      .i_ip_ecn     (ip_ecn),
      .i_ece        (ece),
      .o_ece        (ece_nxt),
      .o_ack_now    (ack_now)
  );

  // Model: one ECE bit per connection, as the receive bank holds it
  logic model_ece[NC];
  logic dut_ece[NC];
  logic conn_ecn[NC];
  cc_algo_e conn_algo[NC];

  function automatic logic model_counts();
    if (!valid || !ecn_on) return 1'b0;
    if (state == TCP_CLOSED || state == TCP_LISTEN || state == TCP_SYN_SENT ||
        state == TCP_SYN_RCVD)
      return 1'b0;
    if (!acceptable || paws_fail || ack_beyond) return 1'b0;
    if (flags.rst || flags.syn || !flags.ack) return 1'b0;
    return payload_len != 0;
  endfunction

  int errors = 0;
  int n_set = 0;
  int n_cleared_by_cwr = 0;
  int n_kept_ce_cwr = 0;
  int n_dctcp_change = 0;
  int n_ignored = 0;

  initial begin
    int c;
    logic expect_ece;
    logic expect_ack;
    logic counts;
    logic ce;

    for (int i = 0; i < NC; i++) begin
      model_ece[i] = 1'b0;
      dut_ece[i] = 1'b0;
      conn_ecn[i] = (i != 0);
      conn_algo[i] = cc_algo_e'(i % 3);
    end
    valid = 1'b0;
    ecn_on = 1'b0;
    algo = CC_NEWRENO;
    state = TCP_ESTABLISHED;
    acceptable = 1'b0;
    paws_fail = 1'b0;
    ack_beyond = 1'b0;
    flags = '0;
    payload_len = '0;
    ip_ecn = '0;
    ece = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    for (int step = 0; step < STEPS; step++) begin
      @(negedge clk);
      c = $urandom_range(NC - 1);
      valid = ($urandom_range(15) != 0);
      ecn_on = conn_ecn[c];
      algo = conn_algo[c];
      state = ($urandom_range(15) == 0) ? tcp_state_e'($urandom_range(10)) : TCP_ESTABLISHED;
      acceptable = ($urandom_range(7) != 0);
      paws_fail = ($urandom_range(15) == 0);
      ack_beyond = ($urandom_range(31) == 0);
      flags = '0;
      flags.ack = ($urandom_range(31) != 0);
      flags.cwr = ($urandom_range(3) == 0);
      flags.rst = ($urandom_range(63) == 0);
      flags.syn = ($urandom_range(63) == 0);
      flags.fin = ($urandom_range(15) == 0);
      payload_len = ($urandom_range(3) == 0) ? 16'd0 : 16'($urandom_range(1448, 1));
      ip_ecn = 2'($urandom_range(3));
      ece = dut_ece[c];
      #0;

      counts = model_counts();
      ce = ip_ecn == 2'b11;
      expect_ece = model_ece[c];
      if (!ecn_on) begin
        expect_ece = 1'b0;
      end else if (counts && algo == CC_DCTCP) begin
        expect_ece = ce;
      end else if (counts && ce) begin
        expect_ece = 1'b1;
      end else if (counts && flags.cwr) begin
        expect_ece = 1'b0;
      end
      expect_ack = counts && algo == CC_DCTCP && expect_ece != model_ece[c];

      if (counts && algo != CC_DCTCP && ce && !model_ece[c]) n_set++;
      if (counts && algo != CC_DCTCP && !ce && flags.cwr && model_ece[c]) n_cleared_by_cwr++;
      if (counts && algo != CC_DCTCP && ce && flags.cwr && model_ece[c]) n_kept_ce_cwr++;
      if (expect_ack) n_dctcp_change++;
      if (valid && ecn_on && !counts && ce && !model_ece[c]) n_ignored++;

      #1;
      if (valid && (ece_nxt !== expect_ece || ack_now !== expect_ack)) begin
        errors++;
        if (errors <= 10)
          $display("step %0d conn %0d algo %0d: ece %b ack_now %b, expected %b %b", step, c,
                   algo, ece_nxt, ack_now, expect_ece, expect_ack);
      end
      if (valid) begin
        model_ece[c] = expect_ece;
        dut_ece[c] = ece_nxt;
      end
    end

    @(negedge clk);
    valid = 1'b0;
    $display("ECE set %0d, cleared by CWR %0d, kept on CE with CWR %0d, DCTCP changes %0d, CE ignored %0d",
             n_set, n_cleared_by_cwr, n_kept_ce_cwr, n_dctcp_change, n_ignored);
    if (n_set == 0 || n_cleared_by_cwr == 0 || n_kept_ce_cwr == 0 || n_dctcp_change == 0 ||
        n_ignored == 0) begin
      $display("a rule was never exercised");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", errors);
    $finish;
  end

endmodule

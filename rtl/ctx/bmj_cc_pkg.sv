// Constants of congestion control and its side engines
package bmj_cc_pkg;

  // CUBIC time runs in ticks of 1,024 us, the timestamp clock
  localparam int TICK_SHIFT = 10;

  localparam logic [15:0] DCTCP_ALPHA_INIT = 16'hFFFF;

  // RTT sample and estimator widths, in microseconds
  localparam int RTT_US_W = 20;
  localparam int RTO_US_W = 24;

  // SRTT and RTTVAR after one RTT sample
  typedef struct packed {
    logic [RTO_US_W-1:0] srtt_us8;
    logic [RTO_US_W-1:0] rttvar_us4;
  } rtt_est_t;

  // RFC 6298 section 2, with shifts only. Each outcome is one sum of the bank
  // fields and the sample, and the sign of the error picks between the two
  // RTTVAR steps, so the estimator takes one carry chain behind the sample.
  function automatic rtt_est_t rtt_estimate(
      input logic [RTO_US_W-1:0] srtt_us8, input logic [RTO_US_W-1:0] rttvar_us4,
      input logic have_rtt, input logic [RTT_US_W-1:0] rtt_us);
    logic [RTO_US_W-1:0] sample;
    logic [RTO_US_W-1:0] srtt;
    logic [RTO_US_W:0] error;
    logic [RTO_US_W-1:0] rttvar_rise;
    logic [RTO_US_W-1:0] rttvar_fall;
    rtt_est_t est;

    sample = {{(RTO_US_W - RTT_US_W) {1'b0}}, rtt_us};
    srtt = {3'd0, srtt_us8[RTO_US_W-1:3]};
    error = {1'b0, sample} - {1'b0, srtt};
    rttvar_rise = rttvar_us4 - (rttvar_us4 >> 2) + sample - srtt;
    rttvar_fall = rttvar_us4 - (rttvar_us4 >> 2) + srtt - sample;

    if (!have_rtt) begin
      est.srtt_us8   = {1'b0, rtt_us, 3'd0};
      est.rttvar_us4 = {3'd0, rtt_us, 1'b0};
    end else begin
      est.srtt_us8 = srtt_us8 - srtt + sample;
      est.rttvar_us4 = (rttvar_fall & {RTO_US_W{error[RTO_US_W]}}) |
          (rttvar_rise & {RTO_US_W{!error[RTO_US_W]}});
    end
    return est;
  endfunction

endpackage

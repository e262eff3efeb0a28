// Constants of congestion control and its side engines
package bmj_cc_pkg;

  // CUBIC time runs in ticks of 1,024 us, the timestamp clock
  localparam int TICK_SHIFT = 10;

  localparam logic [15:0] DCTCP_ALPHA_INIT = 16'hFFFF;

endpackage

// Constants and result type of congestion control and its side engines
package bmj_cc_pkg;

  // CUBIC time runs in ticks of 1,024 us, the timestamp clock
  localparam int TICK_SHIFT = 10;

  localparam logic [15:0] DCTCP_ALPHA_INIT = 16'hFFFF;

  // Side-engine result, delivered to bmj_cc by a later event of the connection
  typedef struct packed {
    logic [3:0] gen;
    logic k_valid;
    logic [31:0] wmax;
    logic [15:0] k;
    logic target_valid;
    logic [31:0] wnow;
    logic [31:0] cnt;
    logic alpha_valid;
    logic [15:0] alpha;
    logic reduce_valid;
    logic [31:0] ssthresh;
  } cc_result_t;

endpackage

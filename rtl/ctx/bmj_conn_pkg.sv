// Types shared by the parts of bmj_conn
package bmj_conn_pkg;
  import bmj_pkg::*;

  // Release with the closing report it owes the host
  typedef struct packed {
    release_t rel;
    logic report;
    status_e status;
  } closing_t;

  // Settings of a listener, kept at the index the listen table gave it
  typedef struct packed {
    logic valid;
    qp_id_t qp;
    logic [7:0] backlog;
    logic ts_ok;
    logic sack_ok;
    logic ecn_ok;
    logic delack_en;
    logic [3:0] rcv_wscale;
    cc_algo_e cc_algo;
    logic [15:0] mss;
  } listener_t;

endpackage

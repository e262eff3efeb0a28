// Types shared by the parts of bmj_conn
package bmj_conn_pkg;
  import bmj_pkg::*;

  // Release with the closing report it owes the host
  typedef struct packed {
    release_t rel;
    logic report;
    status_e status;
  } closing_t;

endpackage

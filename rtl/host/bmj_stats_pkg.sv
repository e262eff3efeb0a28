// Types of the per-connection counters and the CONN_STATS record
package bmj_stats_pkg;
  import bmj_pkg::*;
  import bmj_ctx_pkg::*;

  // Counters of one direction: segments and payload bytes, and one marked kind
  // of segment (duplicate ACKs on receive, retransmissions on transmit)
  typedef struct packed {
    logic [63:0] segs;
    logic [63:0] bytes;
    logic [31:0] marked;
  } conn_count_t;

  // Update, clear or read of one connection's counters. A read is an update
  // that adds nothing.
  typedef struct packed {
    logic clear;
    conn_id_t id;
    logic seg;
    logic [15:0] bytes;
    logic mark;
  } count_op_t;

  // Connection state captured when CONN_STATS passes the context pipeline
  typedef struct packed {
    logic live;
    qp_id_t qp;
    conn_id_t conn;
    inc_t inc;
    logic [63:0] cookie;
    logic [63:6] addr;
    logic [31:0] srtt_us;
    logic [31:0] cwnd;
    tcp_state_e state;
  } stats_cmd_t;

  // Record as written to host memory, byte 0 in bits 7:0
  typedef struct packed {
    logic [119:0] reserved;
    logic [7:0] state;
    logic [31:0] cwnd;
    logic [31:0] srtt_us;
    logic [31:0] dupacks;
    logic [31:0] rtx_segs;
    logic [63:0] tx_bytes;
    logic [63:0] tx_segs;
    logic [63:0] rx_bytes;
    logic [63:0] rx_segs;
  } stats_record_t;

  localparam int RECORD_BYTES = 64;
  localparam int RECORD_HALF_BYTES = 32;

endpackage

// Types passed between the parts of the receive compute
package bmj_rx_tcp_pkg;
  import bmj_pkg::*;
  import bmj_ctx_pkg::*;

  localparam int RTT_W = 20;

  // Protocol timer kinds
  typedef enum logic [2:0] {
    PT_NONE = 3'd0,
    PT_RTX = 3'd1,
    PT_PERSIST = 3'd2,
    PT_KEEPALIVE = 3'd3,
    PT_SYN = 3'd4,
    PT_TIME_WAIT = 3'd5
  } ptimer_kind_e;

  // ACK owed by a connection (rxs.ack_owed)
  localparam logic [1:0] OWED_NONE = 2'd0;
  localparam logic [1:0] OWED_SMALL = 2'd1;
  localparam logic [1:0] OWED_FULL = 2'd2;

  // Congestion-control request, classified in X1 and applied by bmj_cc in X2
  typedef struct packed {
    logic init;
    logic ack_new;
    logic dup_inflate;
    logic recovery_enter;
    logic sack_recovery;
    logic partial_ack;
    logic full_ack;
    logic timeout;
    logic rto_record;
    logic rto_undo;
    logic rtt_valid;
    logic [31:0] acked;
    logic [31:0] flight;
    logic ece;
    logic result_valid;
    cc_result_t result;
  } cc_req_t;

  // Timer command; an arm takes its deadline from the clock in X2
  typedef struct packed {
    logic valid;
    tmr_cmd_t cmd;
    logic [TICK_W-1:0] interval_us;
  } tmr_plan_t;

  // Template of a connection offloaded by the host
  /* verilator lint_off UNUSEDSIGNAL */
  // The sequence numbers and window of the offload go to the other banks
  function automatic tmpl_t tmpl_from_offload(input host_event_t host, input inc_t inc);
    tmpl_t tmpl;
    tmpl = '0;
    tmpl.inc = inc;
    tmpl.in_use = 1'b1;
    tmpl.v6 = host.offload.tuple.v6;
    tmpl.remote_mac = host.offload.remote_mac;
    tmpl.vlan_present = host.offload.vlan_present;
    tmpl.vlan_tci = host.offload.vlan_tci;
    tmpl.local_ip = host.offload.tuple.local_ip;
    tmpl.remote_ip = host.offload.tuple.remote_ip;
    tmpl.local_port = host.offload.tuple.local_port;
    tmpl.remote_port = host.offload.tuple.remote_port;
    tmpl.ttl = host.offload.ttl;
    tmpl.tclass = host.offload.tclass;
    tmpl.flow_label = host.offload.flow_label;
    tmpl.mss = host.offload.mss;
    tmpl.snd_wscale = host.offload.snd_wscale;
    tmpl.rcv_wscale = host.offload.rcv_wscale;
    tmpl.ts_ok = host.offload.ts_ok;
    tmpl.sack_ok = host.offload.sack_ok;
    tmpl.ecn_ok = host.offload.ecn_ok;
    tmpl.delack_en = host.offload.delack_en;
    tmpl.cc_algo = host.offload.cc_algo;
    tmpl.qp = host.qp;
    tmpl.pace_en = host.offload.pace_en;
    tmpl.keepalive = host.offload.keepalive;
    tmpl.pace_ps_per_byte = host.offload.pace_ps_per_byte;
    return tmpl;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Handshake decision of bmj_rx_tcp_state. take hands the whole event to it;
  // establish lets the event go on as in ESTABLISHED from the state in rxs.
  // established marks cpl as the STATE entry with value 0 = 3, which the
  // receive ring writes instead of the completion output.
  typedef struct packed {
    logic take;
    logic establish;
    logic connect;
    tmpl_t tmpl;
    logic tmpl_we;
    rxs_t rxs;
    logic cpl_valid;
    cpl_req_t cpl;
    logic established;
    logic syn;
    logic limit;
    logic ack_now;
    logic dupack;
    logic required;
    logic challenge;
    logic rst_valid;
    rst_req_t rst;
    logic close;
    logic arm;
    logic [TICK_W-1:0] interval_us;
    logic cancel;
    logic cc_init;
    logic ring_init;
  } hs_plan_t;

endpackage

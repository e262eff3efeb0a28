// Bank write, transmit-compute results and messages of the receive compute
module bmj_rx_tcp_msg
  import bmj_pkg::*;
  import bmj_ctx_pkg::*;
(
    input logic i_valid,
    input pipe_ev_t i_ev,
    input tmpl_t i_tmpl,
    input rxs_t i_rxs,
    input rxs_t i_rxs_nxt,
    input logic [31:0] i_cwnd,
    input logic i_alloc,
    input logic i_ring_init,
    input logic i_established,
    input logic [31:0] i_options,
    input logic [15:0] i_eff_mss,
    input logic i_ack_now,
    input logic i_dupack,
    input logic i_required,
    input logic i_rst_now,
    input inc_t i_msg_inc,
    input inc_t i_new_inc,
    input seq_t i_snd_nxt,
    input sched_op_e i_sched_op,
    input ctrl_bits_t i_sched_ctrl,
    output rxs_t o_rxs,
    output rx2tx_t o_rx2tx,
    output rxbuf_post_t o_rxbuf,
    output retire_t o_retire,
    output lookup_cmd_t o_ins,
    output sched_msg_t o_sched,
    output release_t o_release
);

  localparam int SACK_BLOCKS_WITH_TS = 3;

  // Bank write and the results for the transmit compute
  always_comb begin
    int unsigned limit;
    o_rxs = i_rxs_nxt;

    limit = i_tmpl.ts_ok ? SACK_BLOCKS_WITH_TS : SACK_BLOCKS;
    o_rx2tx = '0;
    o_rx2tx.ack_now = i_valid && i_ack_now;
    o_rx2tx.dupack = i_valid && i_dupack;
    o_rx2tx.required = i_valid && i_required;
    o_rx2tx.rst_now = i_valid && i_rst_now;
    o_rx2tx.rcv_nxt = i_rxs_nxt.rcv_nxt;
    o_rx2tx.snd_una = i_rxs_nxt.snd_una;
    o_rx2tx.snd_wnd = i_rxs_nxt.snd_wnd;
    o_rx2tx.cwnd = i_alloc ? {16'd0, i_eff_mss} * 10 : i_cwnd;
    o_rx2tx.epoch = i_rxs_nxt.epoch;
    o_rx2tx.tsecr = i_rxs_nxt.ts_recent;
    o_rx2tx.ece = i_rxs_nxt.ece_pending;
    o_rx2tx.state = i_rxs_nxt.state;

    // SACK option (RFC 2018 section 4): the held ranges, most recent first
    for (int i = 0; i < SACK_BLOCKS; i++) begin
      if (i_tmpl.sack_ok && !i_alloc && i_rxs_nxt.ooo_valid[i] && i < int'(limit)) begin
        o_rx2tx.sack_count = 3'(i + 1);
        o_rx2tx.sack[i] = i_rxs_nxt.ooo[i];
      end
    end
  end

  // Messages; a CONNECT opens its receive ring again once the SYN-ACK gives RCV.NXT
  logic ring_open;

  assign ring_open = i_alloc || i_ring_init;

  always_comb begin
    o_rxbuf.init = ring_open;
    o_rxbuf.established = i_established;
    o_rxbuf.options = i_established ? i_options : '0;
    o_rxbuf.conn = i_ev.conn;
    o_rxbuf.inc = i_msg_inc;
    o_rxbuf.qp = i_alloc ? i_ev.host.qp : i_tmpl.qp;
    o_rxbuf.addr = i_ev.host.addr;
    o_rxbuf.len = i_ev.host.len;
    o_rxbuf.seq_start = ring_open ? i_rxs_nxt.posted_edge : i_rxs.posted_edge;

    o_retire.conn = i_ev.conn;
    o_retire.inc = i_msg_inc;
    o_retire.snd_una = i_rxs_nxt.snd_una;

    o_ins.op = LK_INSERT;
    o_ins.tuple = i_ev.host.offload.tuple;
    o_ins.conn = i_ev.conn;
    o_ins.inc = i_new_inc;
    o_ins.listen_idx = '0;

    o_sched = '0;
    o_sched.op = i_sched_op;
    o_sched.conn = i_ev.conn;
    o_sched.inc = i_msg_inc;
    o_sched.snd_nxt = i_snd_nxt;
    o_sched.epoch = i_rxs_nxt.epoch;
    o_sched.ctrl = i_sched_ctrl;
    o_sched.pace_en = i_tmpl.pace_en;
    o_sched.pace_ps_per_byte = i_tmpl.pace_ps_per_byte;

    o_release.conn = i_ev.conn;
    o_release.inc = i_ev.inc;
    o_release.tuple.v6 = i_tmpl.v6;
    o_release.tuple.remote_ip = i_tmpl.remote_ip;
    o_release.tuple.local_ip = i_tmpl.local_ip;
    o_release.tuple.remote_port = i_tmpl.remote_port;
    o_release.tuple.local_port = i_tmpl.local_port;
    o_release.qp = i_tmpl.qp;
  end

endmodule

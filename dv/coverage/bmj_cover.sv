// Test plan cover points, bound into the RTL of the top-level testbench
//
// These modules only sample. The report reads their bins from coverage.dat,
// because get_coverage() returns 0 in this Verilator and binsof is ignored.
// Each module registers what it samples and the covergroups sample on the
// falling edge, because sampling ports of the bound instance on the rising
// edge mixed values of two cycles in this Verilator.

// Host commands into the pipeline, and SEND into the send ring
module bmj_cover_host_disp
  import bmj_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input logic i_ready,
    input host_event_t i_ev,
    input logic i_send_valid,
    input logic i_send_ready
);

  logic take_r;
  opcode_e op_r;

  always_ff @(posedge i_clk) begin
    take_r <= i_rst_n && ((i_valid && i_ready) || (i_send_valid && i_send_ready));
    op_r   <= (i_send_valid && i_send_ready) ? OP_SEND : i_ev.op;
  end

  covergroup cg_command @(negedge i_clk iff take_r);
    cp_op: coverpoint op_r {
      bins listen = {OP_LISTEN};
      bins connect = {OP_CONNECT};
      bins offload = {OP_OFFLOAD};
      bins send = {OP_SEND};
      bins post_recv = {OP_POST_RECV};
      bins close = {OP_CLOSE};
      bins abort = {OP_ABORT};
      bins unlisten = {OP_UNLISTEN};
      bins conn_stats = {OP_CONN_STATS};
    }
  endgroup

  cg_command u_command = new;

endmodule

// Completion kinds and status codes, at the completion writer's inputs
module bmj_cover_host_cpl
  import bmj_pkg::*;
#(
    parameter int N_SRC = 5
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_rx_valid,
    input cpl_req_t i_rx,
    input logic [N_SRC-1:0] i_src_valid,
    input logic [N_SRC-1:0] i_src_ready,
    input cpl_req_t i_src[N_SRC]
);

  // One completion a cycle is sampled, the lowest source first
  logic take;
  cpl_req_t cpl;

  always_comb begin
    take = i_rx_valid;
    cpl  = i_rx;
    for (int s = N_SRC - 1; s >= 0; s--) begin
      if (i_src_valid[s] && i_src_ready[s]) begin
        take = 1'b1;
        cpl  = i_src[s];
      end
    end
  end

  logic take_r;
  cpl_req_t cpl_r;

  always_ff @(posedge i_clk) begin
    take_r <= i_rst_n && take;
    cpl_r  <= cpl;
  end

  covergroup cg_completion @(negedge i_clk iff take_r);
    cp_kind: coverpoint cpl_r.kind {
      bins cmd = {CQ_CMD};
      bins send = {CQ_SEND};
      bins recv = {CQ_RECV};
      bins state = {CQ_STATE};
      bins raw_send = {CQ_RAW_SEND};
      bins raw_recv = {CQ_RAW_RECV};
    }
    cp_status: coverpoint cpl_r.status {
      bins ok = {ST_OK};
      bins unknown_conn = {ST_UNKNOWN_CONN};
      bins wrong_state = {ST_WRONG_STATE};
      bins ring_full = {ST_RING_FULL};
      bins no_context = {ST_NO_CONTEXT};
      bins tuple_in_use = {ST_TUPLE_IN_USE};
      bins listen_full = {ST_LISTEN_FULL};
      bins aborted = {ST_ABORTED};
      bins bad_opcode = {ST_BAD_OPCODE};
      bins dma_error = {ST_DMA_ERROR};
      bins reset = {ST_RESET};
      bins timeout = {ST_TIMEOUT};
      bins bad_param = {ST_BAD_PARAM};
      bins addr_in_use = {ST_ADDR_IN_USE};
      bins not_listening = {ST_NOT_LISTENING};
      bins lookup_full = {ST_LOOKUP_FULL};
    }
  endgroup

  cg_completion u_completion = new;

endmodule

// Exception frames by reason
module bmj_cover_exc
  import bmj_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input exc_notice_t i_exc
);

  logic take_r;
  exc_reason_e reason_r;

  always_ff @(posedge i_clk) begin
    take_r   <= i_rst_n && i_valid;
    reason_r <= i_exc.reason;
  end

  covergroup cg_exception @(negedge i_clk iff take_r);
    cp_reason: coverpoint reason_r {
      bins arp = {EXC_ARP};
      bins icmp = {EXC_ICMP};
      bins non_tcp = {EXC_NON_TCP};
      bins not_local = {EXC_NOT_LOCAL};
      bins ip_fragment = {EXC_IP_FRAGMENT};
      bins ipv6_ext = {EXC_IPV6_EXT};
      bins bad_eth = {EXC_BAD_ETH};
      bins bad_ip = {EXC_BAD_IP};
      bins bad_ip_csum = {EXC_BAD_IP_CSUM};
      bins bad_tcp = {EXC_BAD_TCP};
      bins other_ethertype = {EXC_OTHER_ETHERTYPE};
    }
  endgroup

  cg_exception u_exception = new;

endmodule

// Timer arms, cancels and expiries by kind
module bmj_cover_timer
  import bmj_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_cmd_valid,
    input tmr_cmd_t i_cmd,
    input logic i_exp_valid,
    input logic i_exp_ready,
    input tmr_event_t i_exp
);

  logic cmd_r;
  tmr_op_e op_r;
  tmr_which_e which_r;
  logic fire_r;
  tmr_which_e fire_which_r;

  always_ff @(posedge i_clk) begin
    cmd_r <= i_rst_n && i_cmd_valid;
    op_r <= i_cmd.op;
    which_r <= i_cmd.which;
    fire_r <= i_rst_n && i_exp_valid && i_exp_ready;
    fire_which_r <= i_exp.which;
  end

  covergroup cg_timer_cmd @(negedge i_clk iff cmd_r);
    cp_op: coverpoint op_r {bins arm = {TMR_ARM}; bins cancel = {TMR_CANCEL};}
    cp_which: coverpoint which_r {bins proto = {TMR_PROTO}; bins delack = {TMR_DELACK};}
    x_op_which: cross cp_op, cp_which;
  endgroup

  covergroup cg_timer_fire @(negedge i_clk iff fire_r);
    cp_which: coverpoint fire_which_r {bins proto = {TMR_PROTO}; bins delack = {TMR_DELACK};}
  endgroup

  cg_timer_cmd  u_timer_cmd = new;
  cg_timer_fire u_timer_fire = new;

endmodule

// Connection states and transitions, at the receive state bank's write in W
module bmj_cover_conn_state
  import bmj_pkg::*;
  import bmj_ctx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_x_valid,
    input rxs_t i_x_rxs,
    input logic i_write,
    input rxs_t i_w_rxs
);

  // The state read in X1 reaches W two cycles later with its event
  tcp_state_e x2_state_r;
  tcp_state_e w_state_r;
  logic write_r;
  tcp_state_e state_r;
  logic [7:0] move_r;

  always_ff @(posedge i_clk) begin
    x2_state_r <= i_x_rxs.state;
    w_state_r <= x2_state_r;
    write_r <= i_rst_n && i_write;
    state_r <= i_w_rxs.state;
    move_r <= {4'(w_state_r), 4'(i_w_rxs.state)};
  end

  covergroup cg_conn_state @(negedge i_clk iff write_r);
    cp_state: coverpoint state_r {
      bins closed = {TCP_CLOSED};
      bins syn_sent = {TCP_SYN_SENT};
      bins syn_rcvd = {TCP_SYN_RCVD};
      bins established = {TCP_ESTABLISHED};
      bins fin_wait_1 = {TCP_FIN_WAIT_1};
      bins fin_wait_2 = {TCP_FIN_WAIT_2};
      bins close_wait = {TCP_CLOSE_WAIT};
      bins closing = {TCP_CLOSING};
      bins last_ack = {TCP_LAST_ACK};
      bins time_wait = {TCP_TIME_WAIT};
    }
    cp_move: coverpoint move_r {
      bins closed_syn_sent = {8'h02};
      bins closed_syn_rcvd = {8'h03};
      bins closed_established = {8'h04};
      bins syn_sent_syn_rcvd = {8'h23};
      bins syn_sent_established = {8'h24};
      bins syn_sent_closed = {8'h20};
      bins syn_rcvd_established = {8'h34};
      bins syn_rcvd_fin_wait_1 = {8'h35};
      bins syn_rcvd_closed = {8'h30};
      bins established_fin_wait_1 = {8'h45};
      bins established_close_wait = {8'h47};
      bins established_closed = {8'h40};
      bins fin_wait_1_fin_wait_2 = {8'h56};
      bins fin_wait_1_closing = {8'h58};
      bins fin_wait_1_time_wait = {8'h5A};
      bins fin_wait_2_time_wait = {8'h6A};
      bins close_wait_last_ack = {8'h79};
      bins closing_time_wait = {8'h8A};
      bins last_ack_closed = {8'h90};
      bins time_wait_closed = {8'hA0};
    }
  endgroup

  cg_conn_state u_conn_state = new;

endmodule

// Register reads and writes
module bmj_cover_regs
  import bmj_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_aw_fire,
    input logic [LITE_ADDR_W-1:0] i_awaddr,
    input logic i_ar_fire,
    input logic [LITE_ADDR_W-1:0] i_araddr
);

  logic aw_r;
  logic [LITE_ADDR_W-1:0] awaddr_r;
  logic ar_r;
  logic [LITE_ADDR_W-1:0] araddr_r;

  always_ff @(posedge i_clk) begin
    aw_r <= i_rst_n && i_aw_fire;
    awaddr_r <= i_awaddr;
    ar_r <= i_rst_n && i_ar_fire;
    araddr_r <= i_araddr;
  end

  covergroup cg_reg_write @(negedge i_clk iff aw_r);
    cp_global: coverpoint awaddr_r {
      bins ctrl = {16'h0008};
      bins mac_lo = {16'h0010};
      bins mac_hi = {16'h0014};
      bins ipv4 = {16'h0018};
      bins ipv6[] = {16'h0020, 16'h0024, 16'h0028, 16'h002C};
      bins rto_min = {16'h0030};
      bins rto_max = {16'h0034};
      bins delack = {16'h0038};
      bins pace_lead = {16'h003C};
      bins time_wait = {16'h0040};
      bins keepalive = {16'h0044};
      bins retry = {16'h0048};
      bins raw_qp = {16'h004C};
      bins syn_rto = {16'h0050};
      bins isn_key = {16'h0054};
      bins keepalive_intvl = {16'h0058};
    }
    cp_queue_pair: coverpoint awaddr_r[5:2] iff (awaddr_r[15:12] == 4'h1) {
      bins sq_base_lo = {4'd0};
      bins sq_base_hi = {4'd1};
      bins sq_size = {4'd2};
      bins sq_tail = {4'd3};
      bins cq_base_lo = {4'd5};
      bins cq_base_hi = {4'd6};
      bins cq_size = {4'd7};
      bins cq_head = {4'd8};
      bins irq_vector = {4'd10};
      bins coal_count = {4'd11};
      bins coal_time = {4'd12};
      bins irq_arm = {4'd13};
    }
  endgroup

  covergroup cg_reg_read @(negedge i_clk iff ar_r);
    cp_global: coverpoint araddr_r {
      bins id = {16'h0000};
      bins build = {16'h0004};
      bins ctrl = {16'h0008};
      bins status = {16'h000C};
      bins mac_lo = {16'h0010};
      bins mac_hi = {16'h0014};
      bins ipv4 = {16'h0018};
      bins ipv6[] = {16'h0020, 16'h0024, 16'h0028, 16'h002C};
      bins rto_min = {16'h0030};
      bins rto_max = {16'h0034};
      bins delack = {16'h0038};
      bins pace_lead = {16'h003C};
      bins time_wait = {16'h0040};
      bins keepalive = {16'h0044};
      bins retry = {16'h0048};
      bins raw_qp = {16'h004C};
      bins syn_rto = {16'h0050};
      bins isn_key = {16'h0054};
      bins keepalive_intvl = {16'h0058};
      bins free_conn = {16'h0060};
      bins lookup_used = {16'h0064};
      bins timer_used = {16'h0068};
      bins sched_used = {16'h006C};
      bins busy = {16'h0070};
    }
    cp_queue_pair: coverpoint araddr_r[5:2] iff (araddr_r[15:12] == 4'h1) {
      bins sq_base_lo = {4'd0};
      bins sq_base_hi = {4'd1};
      bins sq_size = {4'd2};
      bins sq_tail = {4'd3};
      bins sq_head = {4'd4};
      bins cq_base_lo = {4'd5};
      bins cq_base_hi = {4'd6};
      bins cq_size = {4'd7};
      bins cq_head = {4'd8};
      bins cq_tail = {4'd9};
      bins irq_vector = {4'd10};
      bins coal_count = {4'd11};
      bins coal_time = {4'd12};
      bins irq_arm = {4'd13};
      bins qp_status = {4'd14};
    }
  endgroup

  cg_reg_write u_reg_write = new;
  cg_reg_read  u_reg_read = new;

endmodule

// Binds
bind bmj_host_disp bmj_cover_host_disp u_cover_host_disp (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(o_ev_valid),
    .i_ready(i_ev_ready),
    .i_ev   (o_ev),
    .i_send_valid(o_send_valid),
    .i_send_ready(i_send_ready)
);

bind bmj_host_cpl bmj_cover_host_cpl #(
    .N_SRC(N_SRC)
) u_cover_host_cpl (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_rx_valid (i_rx_cpl_valid),
    .i_rx       (i_rx_cpl),
    .i_src_valid(i_src_valid),
    .i_src_ready(o_src_ready),
    .i_src      (i_src)
);

bind bmj_exc bmj_cover_exc u_cover_exc (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_exc_valid),
    .i_exc  (i_exc)
);

bind bmj_timer bmj_cover_timer u_cover_timer (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_cmd_valid(i_cmd_valid),
    .i_cmd      (i_cmd),
    .i_exp_valid(o_exp_valid),
    .i_exp_ready(i_exp_ready),
    .i_exp      (o_exp)
);

bind bmj_ctx bmj_cover_conn_state u_cover_conn_state (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_x_valid(o_x_valid),
    .i_x_rxs  (o_x_rxs),
    .i_write  (rxs_wr),
    .i_w_rxs  (i_w_rxs)
);

bind bmj_host_regs bmj_cover_regs u_cover_regs (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_aw_fire(i_s_awvalid && o_s_awready),
    .i_awaddr (i_s_awaddr),
    .i_ar_fire(i_s_arvalid && o_s_arready),
    .i_araddr (i_s_araddr)
);

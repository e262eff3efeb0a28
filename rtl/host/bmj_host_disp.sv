// Submission dispatch.
// Filled chunks are taken in fetch order and their entries are decoded one at a
// time, so each ring's entries leave in ring order. SEND and the FIN mark of
// CLOSE wait for tx_build's answer before the next entry, and POST_RECV waits
// for rx_place's, so only a buffer that has a ring entry becomes an event. An
// offload or connect whose second entry is not in the chunk is handed back with
// a rewind, and the fetcher reads both entries again once the tail covers it.
// A raw post is offered to bmj_exc only while its queue of posted buffers has
// room, and one that finds it full completes here at once with RING_FULL.
// An entry whose completion would go to a queue pair with a full completion
// list is not started: its chunk is handed back with a rewind to it, so that
// ring waits in host memory and every other ring goes on. Every event and raw
// send handed on owes the store one answer, which o_admit announces.
module bmj_host_disp
  import bmj_pkg::*;
  import bmj_host_pkg::*;
#(
    parameter  int N_QP  = 64,
    localparam int QPI_W = width_of(N_QP)
) (
    input logic i_clk,
    input logic i_rst_n,

    input qp_id_t i_raw_qp,
    input logic [N_QP-1:0] i_qp_full,
    input logic i_raw_full,

    input logic i_chunk_valid,
    input chunk_info_t i_chunk,
    output logic o_ent_rd_en,
    output logic [1:0] o_ent_rd_slot,
    input logic [SQE_W-1:0] i_ent,
    output logic o_release_valid,
    output chunk_release_t o_release,
    output logic o_err_valid,
    output qp_id_t o_err_qp,

    output logic o_ev_valid,
    input logic i_ev_ready,
    output host_event_t o_ev,
    output logic o_send_valid,
    input logic i_send_ready,
    output send_req_t o_send,
    input logic i_send_resp_valid,
    input status_e i_send_resp_status,
    output logic o_offer_valid,
    input logic i_offer_ready,
    output rxbuf_offer_t o_offer,
    input logic i_offer_resp_valid,
    input status_e i_offer_status,
    output logic o_raw_post_valid,
    input logic i_raw_post_ready,
    output raw_req_t o_raw_post,
    output logic o_raw_send_valid,
    input logic i_raw_send_ready,
    output raw_req_t o_raw_send,
    output logic o_cpl_valid,
    input logic i_cpl_ready,
    output cpl_req_t o_cpl,
    output logic o_admit_valid,
    output qp_id_t o_admit_qp
);

  typedef enum logic [4:0] {
    D_IDLE,
    D_READ,
    D_LATCH,
    D_DECODE,
    D_READ2,
    D_LATCH2,
    D_PAIR,
    D_EVENT,
    D_SEND,
    D_SEND_WAIT,
    D_OFFER,
    D_OFFER_WAIT,
    D_RAW_SEND,
    D_RAW_POST,
    D_CPL,
    D_NEXT,
    D_RELEASE
  } disp_state_e;

  disp_state_e state_r;
  chunk_info_t chunk_r;
  logic [1:0] slot_r;
  logic [SQE_W-1:0] ent_r;
  logic [SQE_W-1:0] first_r;
  host_event_t ev_r;
  send_req_t send_r;
  raw_req_t raw_r;
  cpl_req_t cpl_r;
  chunk_release_t release_r;
  logic is_close_r;
  logic redo_r;
  logic send_answer;
  logic offer_answer;
  logic own_full_r;
  logic raw_op;
  logic must_wait;

  // Entry fields
  function automatic logic [7:0] byte_at(input logic [SQE_W-1:0] e, input int i);
    return e[8*i+:8];
  endfunction

  function automatic logic [15:0] le16(input logic [SQE_W-1:0] e, input int i);
    return e[8*i+:16];
  endfunction

  function automatic logic [31:0] le32(input logic [SQE_W-1:0] e, input int i);
    return e[8*i+:32];
  endfunction

  function automatic logic [63:0] le64(input logic [SQE_W-1:0] e, input int i);
    return e[8*i+:64];
  endfunction

  // Addresses are in network order: the first byte is the most significant
  function automatic logic [127:0] be_bytes(input logic [SQE_W-1:0] e, input int i, input int n);
    logic [127:0] v;
    v = '0;
    for (int k = 0; k < 16; k++) begin
      if (k < n) begin
        v = {v[119:0], e[8*(i+k)+:8]};
      end
    end
    return v;
  endfunction

  function automatic ip_addr_t ip_field(input logic [SQE_W-1:0] e, input int i, input logic v6);
    return v6 ? be_bytes(e, i, 16) : {96'd0, be_bytes(e, i, 4) [31:0]};
  endfunction

  function automatic logic bad_len(input logic [31:0] len);
    return (len == '0) || (len[31] && (len[30:0] != '0));
  endfunction

  function automatic offload_t offload_from(input logic [SQE_W-1:0] e1, input logic [SQE_W-1:0] e2);
    offload_t o;
    logic [7:0] flags;
    flags = e1[8*16+:8];
    o = '0;
    o.tuple.v6 = flags[0];
    o.tuple.local_ip = ip_field(e2, 16, flags[0]);
    o.tuple.remote_ip = ip_field(e2, 32, flags[0]);
    o.tuple.local_port = le16(e1, 30);
    o.tuple.remote_port = le16(e1, 32);
    o.remote_mac = be_bytes(e1, 24, 6) [47:0];
    o.vlan_present = flags[1];
    o.vlan_tci = le16(e1, 20);
    o.ttl = byte_at(e1, 19);
    o.tclass = byte_at(e1, 34);
    o.flow_label = le32(e1, 36) [19:0];
    o.mss = le16(e1, 22);
    o.snd_wscale = byte_at(e1, 17) [3:0];
    o.rcv_wscale = byte_at(e1, 17) [7:4];
    o.ts_ok = flags[2];
    o.sack_ok = flags[3];
    o.ecn_ok = flags[4];
    o.delack_en = flags[5];
    o.cc_algo = cc_algo_e'(byte_at(e1, 18) [1:0]);
    o.pace_en = flags[6];
    o.keepalive = flags[7];
    o.pace_ps_per_byte = le32(e1, 56) [23:0];
    o.snd_nxt = le32(e1, 40);
    o.rcv_nxt = le32(e1, 44);
    o.snd_wnd = le32(e1, 48);
    o.ts_recent = le32(e1, 52);
    return o;
  endfunction

  // LISTEN and UNLISTEN: the listener's key and options, with the backlog in len
  function automatic offload_t listen_from(input logic [SQE_W-1:0] e);
    offload_t o;
    o = '0;
    o.tuple.v6 = byte_at(e, 16) [0];
    o.tuple.local_ip = ip_field(e, 32, byte_at(e, 16) [0]);
    o.tuple.local_port = le16(e, 18);
    o.ts_ok = byte_at(e, 16) [2];
    o.sack_ok = byte_at(e, 16) [3];
    o.ecn_ok = byte_at(e, 16) [4];
    o.delack_en = byte_at(e, 16) [5];
    o.rcv_wscale = byte_at(e, 20) [3:0];
    o.cc_algo = cc_algo_e'(byte_at(e, 21) [1:0]);
    o.mss = le16(e, 22);
    return o;
  endfunction

  function automatic host_event_t event_from(input logic [SQE_W-1:0] e, input qp_id_t qp);
    host_event_t ev;
    ev = '0;
    ev.op = opcode_e'(byte_at(e, 0));
    ev.qp = qp;
    ev.conn = e[8*4+:CONN_W];
    ev.inc = e[8*6+:INC_W];
    ev.cookie = le64(e, 8);
    ev.addr = le64(e, 16);
    ev.len = le32(e, 24);
    if (ev.op == OP_LISTEN || ev.op == OP_UNLISTEN) begin
      ev.offload = listen_from(e);
      ev.len = 32'(byte_at(e, 17));
    end
    return ev;
  endfunction

  // Local completion; for CMD the opcode rides in value1[7:0]
  function automatic cpl_req_t local_cpl(input logic [SQE_W-1:0] e, input qp_id_t qp,
                                         input cq_kind_e kind, input status_e status,
                                         input logic [31:0] value0);
    cpl_req_t c;
    c = '0;
    c.kind = kind;
    c.status = status;
    c.qp = qp;
    c.conn = e[8*4+:CONN_W];
    c.inc = e[8*6+:INC_W];
    c.cookie = le64(e, 8);
    c.value0 = value0;
    c.value1 = (kind == CQ_CMD) ? 32'(byte_at(e, 0)) : '0;
    return c;
  endfunction

  // Refused raw post, written on RAW_QP's ring like every RAW_RECV completion
  function automatic cpl_req_t raw_full_cpl(input logic [SQE_W-1:0] e, input qp_id_t qp);
    cpl_req_t c;
    c = '0;
    c.kind = CQ_RAW_RECV;
    c.status = ST_RING_FULL;
    c.qp = qp;
    c.cookie = le64(e, 8);
    return c;
  endfunction

  // Admission. Raw commands complete on RAW_QP's ring, all others on their own.
  // The flags are registered here and lag the lists by three cycles, which
  // lets through at most one entry after a list reaches its limit.
  always_ff @(posedge i_clk) begin
    own_full_r <= i_qp_full[chunk_r.qp[QPI_W-1:0]];
  end

  assign raw_op = (byte_at(ent_r, 0) == OP_RAW_SEND) || (byte_at(ent_r, 0) == OP_RAW_POST_RECV);
  assign must_wait = raw_op ? i_raw_full : own_full_r;

  // The answer may come in the cycle of the handshake or later
  assign send_answer = i_send_resp_valid &&
      ((state_r == D_SEND_WAIT) || ((state_r == D_SEND) && i_send_ready));
  assign offer_answer = i_offer_resp_valid &&
      ((state_r == D_OFFER_WAIT) || ((state_r == D_OFFER) && i_offer_ready));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= D_IDLE;
      slot_r <= '0;
      redo_r <= 1'b0;
      is_close_r <= 1'b0;
    end else begin
      unique case (state_r)
        D_IDLE: begin
          if (i_chunk_valid) begin
            slot_r  <= '0;
            redo_r  <= 1'b0;
            state_r <= (i_chunk.err || i_chunk.stale) ? D_RELEASE : D_READ;
          end
        end
        D_READ: state_r <= D_LATCH;
        D_LATCH: state_r <= D_DECODE;
        D_DECODE: begin
          redo_r <= 1'b0;
          is_close_r <= 1'b0;
          if (must_wait) begin
            state_r <= D_RELEASE;
          end else begin
            unique case (byte_at(
                ent_r, 0
            ))
              OP_OFFLOAD, OP_CONNECT: begin
                if (3'(slot_r) == chunk_r.count - 1'b1) begin
                  state_r <= D_RELEASE;
                end else begin
                  slot_r  <= slot_r + 1'b1;
                  state_r <= D_READ2;
                end
              end
              OP_SEND: state_r <= bad_len(le32(ent_r, 24)) ? D_CPL : D_SEND;
              OP_CLOSE: begin
                is_close_r <= 1'b1;
                state_r <= D_SEND;
              end
              OP_POST_RECV: state_r <= bad_len(le32(ent_r, 24)) ? D_CPL : D_OFFER;
              OP_ABORT, OP_LISTEN, OP_UNLISTEN: state_r <= D_EVENT;
              OP_CONN_STATS: state_r <= D_EVENT;
              OP_RAW_SEND: state_r <= D_RAW_SEND;
              OP_RAW_POST_RECV: state_r <= i_raw_post_ready ? D_RAW_POST : D_CPL;
              default: state_r <= D_CPL;
            endcase
          end
        end
        D_READ2: state_r <= D_LATCH2;
        D_LATCH2: state_r <= D_PAIR;
        D_PAIR: begin
          if (byte_at(ent_r, 0) == OP_SECOND_ENTRY) begin
            state_r <= D_EVENT;
          end else begin
            redo_r  <= 1'b1;
            state_r <= D_CPL;
          end
        end
        D_EVENT: if (i_ev_ready) state_r <= D_NEXT;
        D_SEND: begin
          if (send_answer) begin
            state_r <= (i_send_resp_status != ST_OK) ? D_CPL : (is_close_r ? D_EVENT : D_NEXT);
          end else if (i_send_ready) begin
            state_r <= D_SEND_WAIT;
          end
        end
        D_SEND_WAIT: begin
          if (send_answer) begin
            state_r <= (i_send_resp_status != ST_OK) ? D_CPL : (is_close_r ? D_EVENT : D_NEXT);
          end
        end
        D_OFFER: begin
          if (offer_answer) begin
            state_r <= (i_offer_status == ST_OK) ? D_EVENT : D_CPL;
          end else if (i_offer_ready) begin
            state_r <= D_OFFER_WAIT;
          end
        end
        D_OFFER_WAIT: begin
          if (offer_answer) begin
            state_r <= (i_offer_status == ST_OK) ? D_EVENT : D_CPL;
          end
        end
        D_RAW_SEND: if (i_raw_send_ready) state_r <= D_NEXT;
        D_RAW_POST: if (i_raw_post_ready) state_r <= D_NEXT;
        D_CPL: if (i_cpl_ready) state_r <= redo_r ? D_DECODE : D_NEXT;
        D_NEXT: begin
          slot_r  <= slot_r + 1'b1;
          state_r <= (3'(slot_r) == chunk_r.count - 1'b1) ? D_RELEASE : D_READ;
        end
        D_RELEASE: state_r <= D_IDLE;
        default: state_r <= D_IDLE;
      endcase
    end
  end

  // Messages
  always_ff @(posedge i_clk) begin
    unique case (state_r)
      D_IDLE: begin
        chunk_r <= i_chunk;
        release_r.rewind <= i_chunk.err;
        release_r.idx <= i_chunk.first;
        release_r.need_pair <= 1'b0;
        release_r.hold_own <= 1'b0;
        release_r.hold_raw <= 1'b0;
      end
      D_LATCH, D_LATCH2: ent_r <= i_ent;
      D_DECODE: begin
        first_r <= ent_r;
        ev_r <= event_from(ent_r, chunk_r.qp);
        raw_r.addr <= le64(ent_r, 16);
        raw_r.len <= le16(ent_r, 24);
        raw_r.cookie <= le64(ent_r, 8);
        send_r.conn <= ent_r[8*4+:CONN_W];
        send_r.inc <= ent_r[8*6+:INC_W];
        send_r.qp <= chunk_r.qp;
        send_r.cookie <= le64(ent_r, 8);
        unique case (byte_at(
            ent_r, 0
        ))
          OP_CLOSE: begin
            send_r.addr <= '0;
            send_r.len  <= '0;
            send_r.fin  <= 1'b1;
          end
          default: begin
            send_r.addr <= le64(ent_r, 16);
            send_r.len  <= le32(ent_r, 24);
            send_r.fin  <= 1'b0;
          end
        endcase
        unique case (byte_at(
            ent_r, 0
        ))
          OP_SEND: cpl_r <= local_cpl(ent_r, chunk_r.qp, CQ_SEND, ST_BAD_PARAM, '0);
          OP_POST_RECV: cpl_r <= local_cpl(ent_r, chunk_r.qp, CQ_CMD, ST_BAD_PARAM, '0);
          OP_RAW_POST_RECV: cpl_r <= raw_full_cpl(ent_r, i_raw_qp);
          default: cpl_r <= local_cpl(ent_r, chunk_r.qp, CQ_CMD, ST_BAD_OPCODE, '0);
        endcase
        release_r.rewind <= 1'b1;
        release_r.idx <= chunk_r.first + RING_POS_W'(slot_r);
        release_r.need_pair <= !must_wait;
        release_r.hold_own <= must_wait && !raw_op;
        release_r.hold_raw <= must_wait && raw_op;
      end
      D_PAIR: begin
        ev_r.alloc <= 1'b1;
        ev_r.offload <= offload_from(first_r, ent_r);
        cpl_r <= local_cpl(first_r, chunk_r.qp, CQ_CMD, ST_BAD_OPCODE, '0);
      end
      D_SEND, D_SEND_WAIT: begin
        if (send_answer && i_send_resp_status != ST_OK) begin
          cpl_r <= is_close_r ? local_cpl(first_r, chunk_r.qp, CQ_CMD, i_send_resp_status, '0) :
              local_cpl(first_r, chunk_r.qp, CQ_SEND, i_send_resp_status, send_r.len);
        end
      end
      D_OFFER, D_OFFER_WAIT: begin
        if (offer_answer) begin
          cpl_r <= local_cpl(first_r, chunk_r.qp, CQ_CMD, i_offer_status, '0);
        end
      end
      D_NEXT: begin
        release_r.rewind <= 1'b0;
        release_r.need_pair <= 1'b0;
      end
      default: ;
    endcase
  end

  assign o_ent_rd_en = (state_r == D_READ) || (state_r == D_READ2);
  assign o_ent_rd_slot = slot_r;
  assign o_release_valid = (state_r == D_RELEASE);
  assign o_release = release_r;
  assign o_err_valid = (state_r == D_RELEASE) && chunk_r.err;
  assign o_err_qp = chunk_r.qp;

  assign o_ev_valid = (state_r == D_EVENT);
  assign o_ev = ev_r;
  assign o_send_valid = (state_r == D_SEND);
  assign o_send = send_r;
  assign o_offer_valid = (state_r == D_OFFER);
  assign o_offer.conn = ev_r.conn;
  assign o_offer.inc = ev_r.inc;
  assign o_raw_send_valid = (state_r == D_RAW_SEND);
  assign o_raw_send = raw_r;
  assign o_raw_post_valid = (state_r == D_RAW_POST);
  assign o_raw_post = raw_r;
  assign o_cpl_valid = (state_r == D_CPL);
  assign o_cpl = cpl_r;

  // Answers owed by the units that take events and raw sends
  assign o_admit_valid = (o_ev_valid && i_ev_ready) || (o_raw_send_valid && i_raw_send_ready);
  assign o_admit_qp = (state_r == D_RAW_SEND) ? i_raw_qp : chunk_r.qp;

  // Checks
`ifndef SYNTHESIS
  a_ev_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_ev_valid && !i_ev_ready) |=> (o_ev_valid && $stable(
      o_ev
  )));
  a_send_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_send_valid && !i_send_ready) |=> (o_send_valid && $stable(
      o_send
  )));
  a_cpl_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_cpl_valid && !i_cpl_ready) |=> (o_cpl_valid && $stable(
      o_cpl
  )));
  a_raw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_raw_send_valid && !i_raw_send_ready) |=> o_raw_send_valid);
  a_raw_post_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_raw_post_valid |-> i_raw_post_ready);
  a_answer_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_send_resp_valid |-> send_answer);
  a_offer_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_offer_valid && !i_offer_ready) |=> (o_offer_valid && $stable(
      o_offer
  )));
  a_offer_answer_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_offer_resp_valid |-> offer_answer);
  a_wait_rewinds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == D_DECODE && must_wait) |=>
      (o_release_valid && o_release.rewind && (o_release.hold_own != o_release.hold_raw)));
  a_slot_in_chunk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ent_rd_en |-> (3'(slot_r) < chunk_r.count));
`endif

endmodule

// Completion queue of bmj_conn: command completions of listen commands,
// insert results and refused allocations, and the closing STATE entries of
// the close barrier
//
// Every allocation and listen command keeps room for its completion, so the
// queue never overflows. The caller counts those reservations in i_reserved.
module bmj_conn_cpl
  import bmj_pkg::*;
  import bmj_conn_pkg::*;
#(
    parameter  int N_PEND     = 8,
    localparam int DEPTH      = N_PEND + 4,
    localparam int COUNT_W    = $clog2(DEPTH + 1),
    localparam int RESERVED_W = $clog2(N_PEND + 1) + 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [RESERVED_W-1:0] i_reserved,
    output logic o_room,
    output logic [COUNT_W-1:0] o_count,
    input logic i_listen_done,
    input host_event_t i_listen_ev,
    input status_e i_listen_status,
    output logic o_listen_push,
    input logic i_want_report,
    input logic i_tx_cpl_busy,
    input closing_t i_report,
    output logic o_report_push,
    input logic i_ins_resp,
    input logic i_ins_report,
    input lookup_resp_t i_lookup_resp,
    input logic i_resp_connect,
    input qp_id_t i_resp_qp,
    input logic [63:0] i_resp_cookie,
    input logic i_refuse,
    input logic i_bad_param,
    input host_event_t i_host_event,
    output logic o_cpl_valid,
    input logic i_cpl_ready,
    output cpl_req_t o_cpl
);

  localparam logic [31:0] STATE_CLOSED = 32'd2;

  logic push;
  cpl_req_t push_data;
  logic fifo_ready;

  // Room for one more beside the reservations. tx_build acknowledges its
  // barrier when its ABORTED entries are queued, not when they have left, so
  // the report also waits for its completion output to drain.
  assign o_room = int'(o_count) + int'(i_reserved) < DEPTH;
  assign o_report_push = i_want_report && !i_tx_cpl_busy && !i_ins_resp && !i_refuse &&
      (int'(o_count) + int'(i_reserved) + 1 < DEPTH);
  assign o_listen_push = i_listen_done && !i_ins_resp && !i_refuse && !o_report_push;
  assign push = (i_ins_resp && i_ins_report) || i_refuse || o_report_push || o_listen_push;

  always_comb begin
    push_data = '0;
    push_data.kind = CQ_CMD;
    // Command completions carry their opcode in value1
    push_data.value1 = 32'(OP_OFFLOAD);
    if (o_listen_push) begin
      push_data.status = i_listen_status;
      push_data.value1 = 32'(i_listen_ev.op);
      push_data.qp = i_listen_ev.qp;
      push_data.cookie = i_listen_ev.cookie;
    end else if (o_report_push) begin
      push_data.kind = CQ_STATE;
      push_data.status = i_report.status;
      push_data.qp = i_report.rel.qp;
      push_data.conn = i_report.rel.conn;
      push_data.inc = i_report.rel.inc;
      push_data.value0 = STATE_CLOSED;
      push_data.value1 = '0;
    end else if (i_ins_resp) begin
      if (i_lookup_resp.ok) begin
        push_data.status = ST_OK;
      end else begin
        push_data.status = i_lookup_resp.full ? ST_LOOKUP_FULL : ST_TUPLE_IN_USE;
      end
      push_data.value1 = i_resp_connect ? 32'(OP_CONNECT) : 32'(OP_OFFLOAD);
      push_data.qp = i_resp_qp;
      push_data.conn = i_lookup_resp.conn;
      push_data.inc = i_lookup_resp.inc;
      push_data.cookie = i_resp_cookie;
    end else begin
      push_data.status = i_bad_param ? ST_BAD_PARAM : ST_NO_CONTEXT;
      push_data.value1 = 32'(i_host_event.op);
      push_data.qp = i_host_event.qp;
      push_data.cookie = i_host_event.cookie;
    end
  end

  bmj_fifo #(
      .WIDTH($bits(cpl_req_t)),
      .DEPTH(DEPTH)
  ) u_cpl (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(push),
      .o_ready(fifo_ready),
      .i_data (push_data),
      .o_valid(o_cpl_valid),
      .i_ready(i_cpl_ready),
      .o_data (o_cpl),
      .o_count(o_count)
  );

  // Checks
`ifndef SYNTHESIS
  a_cpl_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> fifo_ready);
  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_ins_resp && i_ins_report, i_refuse, o_report_push, o_listen_push}
  ));
`endif

endmodule

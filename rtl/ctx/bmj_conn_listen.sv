// LISTEN and UNLISTEN, one at a time, from dispatch to the listen table and back
// as a CMD completion; a backlog of 0 is refused without the lookup
//
// We also keep each listener's accepting queue pair, backlog and options at
// the index the listen table answered with, and count its connections in
// SYN_RCVD. A connection that outlives an UNLISTEN still leaves the count of
// its old index, which saturates at 0.
module bmj_conn_listen
  import bmj_pkg::*;
  import bmj_conn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_take,
    input host_event_t i_event,
    input logic i_issue,
    input logic i_resp_valid,
    input listen_status_e i_resp_status,
    input logic [LISTEN_W-1:0] i_resp_index,
    input logic i_push,
    output logic o_busy,
    output logic o_want_issue,
    output logic o_done,
    output host_event_t o_event,
    output status_e o_status,
    input logic [LISTEN_W-1:0] i_read_index,
    output listener_t o_read,
    output logic o_read_full,
    input logic i_open,
    input logic [LISTEN_W-1:0] i_open_index,
    input logic i_leave,
    input logic [LISTEN_W-1:0] i_leave_index
);

  localparam int N_ENTRY = 1 << LISTEN_W;

  typedef enum logic [1:0] {
    LIS_IDLE  = 2'd0,
    LIS_ISSUE = 2'd1,
    LIS_WAIT  = 2'd2,
    LIS_DONE  = 2'd3
  } listen_state_e;

  listen_state_e state_r;

  assign o_busy = (state_r != LIS_IDLE);
  assign o_want_issue = (state_r == LIS_ISSUE);
  assign o_done = (state_r == LIS_DONE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= LIS_IDLE;
    end else begin
      unique case (state_r)
        LIS_IDLE: begin
          if (i_take) begin
            state_r <= (i_event.op == OP_LISTEN && i_event.len[7:0] == '0) ? LIS_DONE : LIS_ISSUE;
          end
        end
        LIS_ISSUE: begin
          if (i_issue) begin
            state_r <= LIS_WAIT;
          end
        end
        LIS_WAIT: begin
          if (i_resp_valid) begin
            state_r <= LIS_DONE;
          end
        end
        default: begin
          if (i_push) begin
            state_r <= LIS_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_take) begin
      o_event  <= i_event;
      o_status <= ST_BAD_PARAM;
    end else if (i_resp_valid) begin
      unique case (i_resp_status)
        LS_OK: o_status <= ST_OK;
        LS_FULL: o_status <= ST_LISTEN_FULL;
        LS_IN_USE: o_status <= ST_ADDR_IN_USE;
        default: o_status <= ST_NOT_LISTENING;
      endcase
    end
  end

  // Listener settings
  listener_t table_r[N_ENTRY];
  logic [N_ENTRY-1:0] valid_r;
  logic [7:0] count_r[N_ENTRY];
  logic added;
  logic removed;
  listener_t added_entry;

  assign added   = i_resp_valid && i_resp_status == LS_OK && o_event.op == OP_LISTEN;
  assign removed = i_resp_valid && i_resp_status == LS_OK && o_event.op == OP_UNLISTEN;

  always_comb begin
    added_entry = '0;
    added_entry.valid = 1'b1;
    added_entry.qp = o_event.qp;
    added_entry.backlog = o_event.len[7:0];
    added_entry.ts_ok = o_event.offload.ts_ok;
    added_entry.sack_ok = o_event.offload.sack_ok;
    added_entry.ecn_ok = o_event.offload.ecn_ok;
    added_entry.delack_en = o_event.offload.delack_en;
    added_entry.rcv_wscale = o_event.offload.rcv_wscale;
    added_entry.cc_algo = o_event.offload.cc_algo;
    added_entry.mss = o_event.offload.mss;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      if (added) begin
        valid_r[i_resp_index] <= 1'b1;
      end
      if (removed) begin
        valid_r[i_resp_index] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (added) begin
      table_r[i_resp_index] <= added_entry;
    end
  end

  // Connections in SYN_RCVD per listener
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N_ENTRY; i++) begin
      if (!i_rst_n || (added && int'(i_resp_index) == i)) begin
        count_r[i] <= '0;
      end else begin
        count_r[i] <= count_r[i] + 8'(i_open && int'(i_open_index) == i) -
            8'(i_leave && int'(i_leave_index) == i && count_r[i] != '0);
      end
    end
  end

  always_comb begin
    o_read = table_r[i_read_index];
    o_read.valid = valid_r[i_read_index];
    o_read_full = count_r[i_read_index] >= table_r[i_read_index].backlog;
  end

  // Checks
`ifndef SYNTHESIS
  a_listen_resp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_resp_valid |-> (state_r == LIS_WAIT));
  a_take_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> (state_r == LIS_IDLE));
  a_push_when_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (state_r == LIS_DONE));
  a_open_valid_listener :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_open |-> valid_r[i_open_index]);
  a_open_within_backlog :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_open |-> (count_r[i_open_index] < table_r[i_open_index].backlog));
`endif

endmodule

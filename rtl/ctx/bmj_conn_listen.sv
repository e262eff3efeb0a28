// LISTEN and UNLISTEN, one at a time, from dispatch to the listen table and back
// as a CMD completion; a backlog of 0 is refused without the lookup
module bmj_conn_listen
  import bmj_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_take,
    input host_event_t i_event,
    input logic i_issue,
    input logic i_resp_valid,
    input listen_status_e i_resp_status,
    input logic i_push,
    output logic o_busy,
    output logic o_want_issue,
    output logic o_done,
    output host_event_t o_event,
    output status_e o_status
);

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

  // Checks
`ifndef SYNTHESIS
  a_listen_resp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_resp_valid |-> (state_r == LIS_WAIT));
  a_take_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> (state_r == LIS_IDLE));
  a_push_when_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (state_r == LIS_DONE));
`endif

endmodule

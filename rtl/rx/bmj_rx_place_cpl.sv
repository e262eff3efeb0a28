// Completion output of bmj_rx_place, a hold register in front of the output
// register. The barrier marker travels beside the report it belongs to.
module bmj_rx_place_cpl
  import bmj_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_load,
    input cpl_req_t i_cpl,
    input logic i_bar_last,
    output logic o_busy,
    output logic o_bar_busy,
    output logic o_valid,
    input logic i_ready,
    output cpl_req_t o_cpl
);

  logic hold_valid_r;
  cpl_req_t hold_r;
  logic out_load;
  logic bar_hold_r;
  logic bar_out_r;

  assign out_load = !o_valid || i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= 1'b0;
      o_valid <= 1'b0;
    end else begin
      if (i_load) begin
        hold_valid_r <= 1'b1;
      end else if (out_load) begin
        hold_valid_r <= 1'b0;
      end
      if (out_load) begin
        o_valid <= hold_valid_r;
      end
    end
  end

  // The barrier is acknowledged only once its last report has been taken, so
  // the ABORTED entry is ahead of the connection's closing state entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bar_hold_r <= 1'b0;
      bar_out_r  <= 1'b0;
    end else begin
      if (i_load) begin
        bar_hold_r <= i_bar_last;
      end else if (out_load) begin
        bar_hold_r <= 1'b0;
      end
      if (out_load) begin
        bar_out_r <= bar_hold_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      hold_r <= i_cpl;
    end
    if (out_load) begin
      o_cpl <= hold_r;
    end
  end

  assign o_busy = hold_valid_r;
  assign o_bar_busy = bar_hold_r || bar_out_r;

`ifndef SYNTHESIS
  a_hold_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> (!hold_valid_r || out_load));
  a_cpl_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && !i_ready) |=> (o_valid && $stable(
      o_cpl
  )));
`endif

endmodule

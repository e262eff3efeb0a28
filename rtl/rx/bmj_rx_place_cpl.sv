// Completion output of bmj_rx_place, a hold register in front of the output
// register. The free marker of a closing report travels beside its entry, or
// alone when the report owes the host none.
module bmj_rx_place_cpl
  import bmj_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_load,
    input cpl_req_t i_cpl,
    input logic i_entry,
    input logic i_free,
    output logic o_busy,
    output logic o_valid,
    input logic i_ready,
    output cpl_req_t o_cpl,
    output logic o_free_valid,
    output conn_id_t o_free_conn
);

  logic hold_valid_r;
  cpl_req_t hold_r;
  logic out_load;
  logic hold_entry_r;
  logic free_hold_r;
  logic free_out_r;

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
        o_valid <= hold_valid_r && hold_entry_r;
      end
    end
  end

  // The ID is freed once its closing entry has been taken, so a new
  // connection's entries can never reach the store ahead of it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_hold_r  <= 1'b0;
      free_out_r   <= 1'b0;
      o_free_valid <= 1'b0;
    end else begin
      if (i_load) begin
        free_hold_r <= i_free;
      end else if (out_load) begin
        free_hold_r <= 1'b0;
      end
      if (out_load) begin
        free_out_r <= free_hold_r;
      end
      o_free_valid <= free_out_r && out_load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      hold_r <= i_cpl;
      hold_entry_r <= i_entry;
    end
    if (out_load) begin
      o_cpl <= hold_r;
    end
    o_free_conn <= o_cpl.conn;
  end

  assign o_busy = hold_valid_r;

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

// Link, record, mark and head RAMs of the timing wheel
//
// The pipeline reads the next link, previous link, record and walk mark of
// the record it issues, and the head of the slot it decides on. The walk and
// the cascade read their own copy of the next links, and the walk its own
// copy of the records, so draining a slot never takes a pipeline read port.
module bmj_timer_wheel_ram #(
    parameter int N_REC = 16384,
    parameter int HEAD_DEPTH = 8192,
    parameter int LINK_W = 15,
    parameter int INFO_W = 64,
    parameter int HEAD_W = 31,
    localparam int REC_W = $clog2(N_REC),
    localparam int HEAD_ADDR_W = $clog2(HEAD_DEPTH)
) (
    input logic i_clk,

    // Writes
    input logic i_next_wr_en,
    input logic [REC_W-1:0] i_next_wr_addr,
    input logic [LINK_W-1:0] i_next_wr_data,
    input logic i_prev_wr_en,
    input logic [REC_W-1:0] i_prev_wr_addr,
    input logic [LINK_W-1:0] i_prev_wr_data,
    input logic i_info_wr_en,
    input logic [REC_W-1:0] i_info_wr_addr,
    input logic [INFO_W-1:0] i_info_wr_data,
    input logic i_mark_wr_en,
    input logic [REC_W-1:0] i_mark_wr_addr,
    input logic i_mark_wr_data,
    input logic i_head_wr_en,
    input logic [HEAD_ADDR_W-1:0] i_head_wr_addr,
    input logic [HEAD_W-1:0] i_head_wr_data,

    // Pipeline reads
    input logic i_issue_rd_en,
    input logic [REC_W-1:0] i_issue_rd_addr,
    output logic [LINK_W-1:0] o_next_rd_data,
    output logic [LINK_W-1:0] o_prev_rd_data,
    output logic [INFO_W-1:0] o_info_rd_data,
    output logic o_mark_rd_data,
    input logic i_head_rd_en,
    input logic [HEAD_ADDR_W-1:0] i_head_rd_addr,
    output logic [HEAD_W-1:0] o_head_rd_data,

    // Walk and cascade reads
    input logic i_scan_next_rd_en,
    input logic [REC_W-1:0] i_scan_next_rd_addr,
    output logic [LINK_W-1:0] o_scan_next_rd_data,
    input logic i_walk_info_rd_en,
    input logic [REC_W-1:0] i_walk_info_rd_addr,
    output logic [INFO_W-1:0] o_walk_info_rd_data
);

  // Link RAMs
  bmj_ram_1r1w #(
      .WIDTH  (LINK_W),
      .DEPTH  (N_REC),
      .OUT_REG(0)
  ) u_next_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_next_wr_en),
      .i_wr_addr(i_next_wr_addr),
      .i_wr_data(i_next_wr_data),
      .i_rd_en  (i_issue_rd_en),
      .i_rd_addr(i_issue_rd_addr),
      .o_rd_data(o_next_rd_data)
  );

  bmj_ram_1r1w #(
      .WIDTH  (LINK_W),
      .DEPTH  (N_REC),
      .OUT_REG(0)
  ) u_next_walk_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_next_wr_en),
      .i_wr_addr(i_next_wr_addr),
      .i_wr_data(i_next_wr_data),
      .i_rd_en  (i_scan_next_rd_en),
      .i_rd_addr(i_scan_next_rd_addr),
      .o_rd_data(o_scan_next_rd_data)
  );

  bmj_ram_1r1w #(
      .WIDTH  (LINK_W),
      .DEPTH  (N_REC),
      .OUT_REG(0)
  ) u_prev_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_prev_wr_en),
      .i_wr_addr(i_prev_wr_addr),
      .i_wr_data(i_prev_wr_data),
      .i_rd_en  (i_issue_rd_en),
      .i_rd_addr(i_issue_rd_addr),
      .o_rd_data(o_prev_rd_data)
  );

  // Record RAMs
  bmj_ram_1r1w #(
      .WIDTH  (INFO_W),
      .DEPTH  (N_REC),
      .OUT_REG(0)
  ) u_info_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_info_wr_en),
      .i_wr_addr(i_info_wr_addr),
      .i_wr_data(i_info_wr_data),
      .i_rd_en  (i_issue_rd_en),
      .i_rd_addr(i_issue_rd_addr),
      .o_rd_data(o_info_rd_data)
  );

  bmj_ram_1r1w #(
      .WIDTH  (INFO_W),
      .DEPTH  (N_REC),
      .OUT_REG(0)
  ) u_info_walk_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_info_wr_en),
      .i_wr_addr(i_info_wr_addr),
      .i_wr_data(i_info_wr_data),
      .i_rd_en  (i_walk_info_rd_en),
      .i_rd_addr(i_walk_info_rd_addr),
      .o_rd_data(o_walk_info_rd_data)
  );

  // Walk marks
  bmj_ram_1r1w #(
      .WIDTH  (1),
      .DEPTH  (N_REC),
      .OUT_REG(0)
  ) u_mark_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_mark_wr_en),
      .i_wr_addr(i_mark_wr_addr),
      .i_wr_data(i_mark_wr_data),
      .i_rd_en  (i_issue_rd_en),
      .i_rd_addr(i_issue_rd_addr),
      .o_rd_data(o_mark_rd_data)
  );

  // Slot heads
  bmj_ram_1r1w #(
      .WIDTH  (HEAD_W),
      .DEPTH  (HEAD_DEPTH),
      .OUT_REG(0)
  ) u_head_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_head_wr_en),
      .i_wr_addr(i_head_wr_addr),
      .i_wr_data(i_head_wr_data),
      .i_rd_en  (i_head_rd_en),
      .i_rd_addr(i_head_rd_addr),
      .o_rd_data(o_head_rd_data)
  );

endmodule

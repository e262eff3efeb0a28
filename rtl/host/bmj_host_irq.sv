// Interrupt coalescing, arm bits and queue-pair error state.
// Each queue pair counts completions written since its last message and starts
// its coalescing timer at the first one. The timers are checked by a scan that
// visits one queue pair a cycle, which is far finer than a microsecond. An armed
// queue pair whose count, timer or error is due gets one message.
module bmj_host_irq
  import bmj_pkg::*;
  import bmj_host_pkg::*;
#(
    parameter  int N_QP  = 64,
    localparam int QPI_W = width_of(N_QP)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [63:0] i_time_ns,

    input logic i_qp_wr_valid,
    input qp_wr_t i_qp_wr,
    input logic i_qp_rd_valid,
    input qp_rd_t i_qp_rd,
    output logic [31:0] o_qp_rd_data,

    input logic i_done_valid,
    input qp_id_t i_done_qp,
    input logic [1:0] i_err_valid,
    input qp_id_t i_err_qp[2],
    output logic [N_QP-1:0] o_error,

    output logic [IRQ_VEC_W-1:0] o_irq_vector,
    output logic o_irq_valid,
    input logic i_irq_ready
);

  typedef enum logic [1:0] {
    I_IDLE,
    I_SEL,
    I_SEND,
    I_GAP
  } irq_state_e;

  logic [31:0] now_us;

  logic [IRQ_VEC_W-1:0] vector_r[N_QP];
  logic [15:0] coal_count_r[N_QP];
  logic [23:0] coal_time_r[N_QP];
  logic [15:0] count_r[N_QP];
  logic [31:0] start_r[N_QP];
  logic [N_QP-1:0] armed_r;
  logic [N_QP-1:0] count_hit_r;
  logic [N_QP-1:0] time_run_r;
  logic [N_QP-1:0] time_hit_r;
  logic [N_QP-1:0] error_r;
  logic [N_QP-1:0] err_irq_r;
  logic [N_QP-1:0] fire_r;

  // Timer scan
  logic [QPI_W-1:0] scan_idx_r;
  logic scan1_valid_r;
  logic [QPI_W-1:0] scan1_idx_r;
  logic [31:0] scan1_start_r;
  logic [23:0] scan1_limit_r;
  logic scan2_valid_r;
  logic [QPI_W-1:0] scan2_idx_r;
  logic [31:0] scan2_start_r;
  logic [23:0] scan2_limit_r;
  logic [31:0] scan2_elapsed_r;
  logic scan_due;

  // Message
  irq_state_e irq_state_r;
  logic [QPI_W-1:0] irq_qp_r;
  logic arb_valid;
  // The index is used; the one-hot grant is not
  /* verilator lint_off UNUSEDSIGNAL */
  logic [N_QP-1:0] arb_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [QPI_W-1:0] arb_idx;
  logic sent;

  bmj_host_usclk u_usclk (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_time_ns(i_time_ns),
      .o_now_us (now_us)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_idx_r <= '0;
      scan1_valid_r <= 1'b0;
      scan2_valid_r <= 1'b0;
    end else begin
      scan_idx_r <= (int'(scan_idx_r) == N_QP - 1) ? '0 : scan_idx_r + 1'b1;
      scan1_valid_r <= time_run_r[scan_idx_r];
      scan2_valid_r <= scan1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    scan1_idx_r <= scan_idx_r;
    scan1_start_r <= start_r[scan_idx_r];
    scan1_limit_r <= coal_time_r[scan_idx_r];
    scan2_idx_r <= scan1_idx_r;
    scan2_start_r <= scan1_start_r;
    scan2_limit_r <= scan1_limit_r;
    scan2_elapsed_r <= now_us - scan1_start_r;
  end

  // The start is only known to the microsecond, so we wait for one tick more than
  // the limit to never fire early. A timer restarted since the scan read it is
  // left for the next visit.
  assign scan_due = scan2_valid_r && (scan2_elapsed_r > 32'(scan2_limit_r)) &&
      (scan2_limit_r != '0) && time_run_r[scan2_idx_r] && (start_r[scan2_idx_r] == scan2_start_r);

  assign sent = (irq_state_r == I_SEND) && i_irq_ready;

  // Per queue pair
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int q = 0; q < N_QP; q++) begin
        vector_r[q] <= '0;
        coal_count_r[q] <= '0;
        coal_time_r[q] <= '0;
        count_r[q] <= '0;
        start_r[q] <= '0;
      end
      armed_r <= '0;
      count_hit_r <= '0;
      time_run_r <= '0;
      time_hit_r <= '0;
      error_r <= '0;
      err_irq_r <= '0;
      fire_r <= '0;
    end else begin
      for (int q = 0; q < N_QP; q++) begin
        logic wr_here;
        logic done_here;
        logic err_here;
        logic clear;
        logic [15:0] threshold;
        logic [31:0] word;
        wr_here = i_qp_wr_valid && (int'(i_qp_wr.qp) == q);
        done_here = i_done_valid && (int'(i_done_qp) == q);
        err_here = (i_err_valid[0] && (int'(i_err_qp[0]) == q)) ||
            (i_err_valid[1] && (int'(i_err_qp[1]) == q));
        clear = sent && (int'(irq_qp_r) == q);
        threshold = (coal_count_r[q] == '0) ? 16'd1 : coal_count_r[q];
        word = '0;

        // Counting and timing
        if (clear) begin
          count_r[q] <= done_here ? 16'd1 : 16'd0;
          time_hit_r[q] <= 1'b0;
          err_irq_r[q] <= 1'b0;
        end else if (done_here && (count_r[q] != '1)) begin
          count_r[q] <= count_r[q] + 1'b1;
        end
        if (done_here && (clear || !time_run_r[q])) begin
          time_run_r[q] <= coal_time_r[q] != '0;
          start_r[q] <= now_us;
        end else if (clear) begin
          time_run_r[q] <= 1'b0;
        end
        if (!clear && scan_due && (int'(scan2_idx_r) == q)) begin
          time_hit_r[q] <= 1'b1;
        end
        count_hit_r[q] <= (count_r[q] >= threshold);
        fire_r[q] <= armed_r[q] && !clear && (count_hit_r[q] || time_hit_r[q] || err_irq_r[q]);

        // Arm
        if (clear) begin
          armed_r[q] <= 1'b0;
        end
        if (wr_here && (i_qp_wr.idx == QR_IRQ_ARM) && i_qp_wr.data[0] && i_qp_wr.mask[0]) begin
          armed_r[q] <= 1'b1;
        end

        // Error state
        if (wr_here && (i_qp_wr.idx == QR_QP_STATUS) && i_qp_wr.data[0] && i_qp_wr.mask[0]) begin
          error_r[q] <= 1'b0;
        end
        if (err_here) begin
          error_r[q] <= 1'b1;
          if (!error_r[q]) begin
            err_irq_r[q] <= 1'b1;
          end
        end

        // Configuration
        if (wr_here) begin
          unique case (i_qp_wr.idx)
            QR_IRQ_VECTOR: begin
              word = merge(32'(vector_r[q]), i_qp_wr.data, i_qp_wr.mask);
              vector_r[q] <= word[IRQ_VEC_W-1:0];
            end
            QR_COAL_COUNT: begin
              word = merge(32'(coal_count_r[q]), i_qp_wr.data, i_qp_wr.mask);
              coal_count_r[q] <= word[15:0];
            end
            QR_COAL_TIME: begin
              word = merge(32'(coal_time_r[q]), i_qp_wr.data, i_qp_wr.mask);
              coal_time_r[q] <= word[23:0];
            end
            default: ;
          endcase
        end
      end
    end
  end

  // One message at a time
  bmj_rr_arb #(
      .N(N_QP)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (fire_r),
      .i_advance  (irq_state_r == I_IDLE),
      .o_valid    (arb_valid),
      .o_grant    (arb_grant),
      .o_grant_idx(arb_idx)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_state_r <= I_IDLE;
    end else begin
      unique case (irq_state_r)
        I_IDLE:  if (arb_valid) irq_state_r <= I_SEL;
        I_SEL:   irq_state_r <= I_SEND;
        I_SEND:  if (i_irq_ready) irq_state_r <= I_GAP;
        I_GAP:   irq_state_r <= I_IDLE;
        default: irq_state_r <= I_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (irq_state_r == I_IDLE) begin
      irq_qp_r <= arb_idx;
    end
    if (irq_state_r == I_SEL) begin
      o_irq_vector <= vector_r[irq_qp_r];
    end
  end

  assign o_irq_valid = (irq_state_r == I_SEND);
  assign o_error = error_r;

  // Register reads
  always_ff @(posedge i_clk) begin
    o_qp_rd_data <= '0;
    if (i_qp_rd_valid) begin
      unique case (i_qp_rd.idx)
        QR_IRQ_VECTOR: o_qp_rd_data <= 32'(vector_r[i_qp_rd.qp[QPI_W-1:0]]);
        QR_COAL_COUNT: o_qp_rd_data <= 32'(coal_count_r[i_qp_rd.qp[QPI_W-1:0]]);
        QR_COAL_TIME: o_qp_rd_data <= 32'(coal_time_r[i_qp_rd.qp[QPI_W-1:0]]);
        QR_QP_STATUS: o_qp_rd_data <= 32'(error_r[i_qp_rd.qp[QPI_W-1:0]]);
        default: ;
      endcase
    end
  end

  // Checks
`ifndef SYNTHESIS
  a_irq_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_irq_valid && !i_irq_ready) |=> (o_irq_valid && $stable(
      o_irq_vector
  )));
  a_irq_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (irq_state_r == I_SEL) |-> armed_r[irq_qp_r]);
`endif

endmodule

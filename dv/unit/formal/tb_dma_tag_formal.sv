// Random drive of the bmj_dma_rd read tag harness
module tb_dma_tag_formal;
  import bmj_pkg::*;

  localparam int DATA_W = 256;
  localparam int N_RTAG = 2;
  localparam int N_RDQ = 2;
  localparam int TAG_W = width_of(N_RTAG);
  localparam int CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [N_RDQ-1:0] rd_valid = '0;
  dma_rd_req_t [N_RDQ-1:0] rd_req = '0;
  logic arready = 1'b0;
  logic [TAG_W-1:0] rid = '0;
  logic [DATA_W-1:0] rdata = '0;
  logic rvalid = 1'b0;
  int issued = 0;
  int returned = 0;
  int all_out_cycles = 0;
  logic [N_RDQ-1:0] taken_r = '0;

  always #1 clk = !clk;

  bmj_dma_tag_formal #(
      .DATA_W(DATA_W),
      .N_RTAG(N_RTAG),
      .N_RDQ (N_RDQ)
  ) u_formal (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_rd_valid (rd_valid),
      .i_rd_req   (rd_req),
      .i_m_arready(arready),
      .i_m_rid    (rid),
      .i_m_rdata  (rdata),
      .i_m_rresp  (2'b00),
      .i_m_rvalid (rvalid)
  );

  function automatic dma_rd_req_t any_req();
    dma_rd_req_t req;
    req = '0;
    req.addr = {52'(0), 6'h3F, 6'($urandom_range(63))};
    req.len = 16'($urandom_range(48, 1));
    req.dst_off = 11'($urandom_range(31));
    req.user = 8'($urandom);
    return req;
  endfunction

  // Stimulus
  // A request stays offered until taken, and read data comes back for a
  // random ID that still owes beats.
  initial begin
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      rst_n <= (cycle > 1) && ($urandom_range(19999) != 0);
      for (int q = 0; q < N_RDQ; q++) begin
        if (!rd_valid[q] || taken_r[q]) begin
          rd_valid[q] <= ($urandom_range(99) < 40);
          rd_req[q]   <= any_req();
        end
      end
      arready <= ($urandom_range(99) < 60);
      rvalid  <= 1'b0;
      if ($urandom_range(99) < ((cycle / 4000) % 2 == 0 ? 80 : 20)) begin
        int start;
        start = $urandom_range(N_RTAG - 1);
        for (int i = 0; i < N_RTAG; i++) begin
          int t;
          t = (start + i) % N_RTAG;
          if (!rvalid && u_formal.owed_r[t] != '0) begin
            rvalid <= 1'b1;
            rid <= TAG_W'(t);
          end
        end
      end
      rdata <= {$urandom, $urandom};
    end
    if (issued < 10000 || returned < 10000 || all_out_cycles < 1000) begin
      $fatal(1, "weak stimulus: %0d tags issued, %0d returned, %0d cycles with every tag out",
             issued, returned, all_out_cycles);
    end
    $display("%0d tags issued, %0d returned, %0d cycles with every tag out", issued, returned,
             all_out_cycles);
    $display("TEST PASSED");
    $finish;
  end

  always_ff @(posedge clk) begin
    taken_r <= rd_valid & u_formal.rd_ready;
    if (rst_n) begin
      issued <= issued + int'(u_formal.u_rd.tag_pop);
      returned <= returned + int'(u_formal.u_rd.clear_valid_r);
      all_out_cycles <= all_out_cycles + int'(u_formal.out_r == '1);
    end
  end

endmodule

// One bmj_fifo against a queue model, compared in every cycle
module tb_fifo_check #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output int   o_errors,
    output int   o_checks
);

  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  bmj_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(in_valid),
      .o_ready(in_ready),
      .i_data (in_data),
      .o_valid(out_valid),
      .i_ready(out_ready),
      .o_data (out_data),
      .o_count(count)
  );

  logic [WIDTH-1:0] queue[$];
  int fill_bias;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  initial begin
    o_errors  = 0;
    o_checks  = 0;
    in_valid  = 0;
    out_ready = 0;
    in_data   = '0;
    fill_bias = 2;
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue.delete();
    end else begin
      // Compare the visible state with the model
      o_checks++;
      if (out_valid !== (queue.size() != 0) || int'(count) != queue.size() ||
          in_ready !== (queue.size() < DEPTH) ||
          (out_valid && out_data !== queue[0])) begin
        o_errors++;
        if (o_errors <= 5) begin
          $display("fifo %0dx%0d: valid %b count %0d data %h, model size %0d head %h", DEPTH, WIDTH,
                   out_valid, count, out_data, queue.size(), (queue.size() != 0) ? queue[0] : '0);
        end
      end

      // Model the edge
      if (out_valid && out_ready && queue.size() != 0) begin
        void'(queue.pop_front());
      end
      if (in_valid && in_ready) begin
        queue.push_back(in_data);
      end
    end

    // Swing between filling and draining so that full, empty and one-deep all occur
    if ($urandom_range(255) == 0) begin
      fill_bias = $urandom_range(4);
    end
    out_ready <= i_rst_n && ($urandom_range(4) >= fill_bias);
    if (!(in_valid && !in_ready)) begin
      in_valid <= i_rst_n && ($urandom_range(4) < fill_bias + 1);
      in_data  <= random_word();
    end
  end

endmodule

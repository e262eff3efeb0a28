// Listen table: local address and port of each listener, searched by lookups
module bmj_lookup_listen
  import bmj_pkg::*;
#(
    parameter  int N_LISTEN = 64,
    localparam int INDEX_W  = width_of(N_LISTEN)
) (
    input logic i_clk,
    input logic i_rst_n,

    input  tuple_t                i_key,
    output logic                  o_hit,
    output logic   [LISTEN_W-1:0] o_index,

    input logic                  i_add_en,
    input logic                  i_del_en,
    input logic   [LISTEN_W-1:0] i_index,
    input tuple_t                i_entry
);

  typedef struct packed {
    logic v6;
    ip_addr_t local_ip;
    logic [15:0] local_port;
  } listen_key_t;

  logic [INDEX_W-1:0] index;
  logic [N_LISTEN-1:0] valid_r;
  listen_key_t [N_LISTEN-1:0] key_r;
  listen_key_t search_key;
  logic [N_LISTEN-1:0] match;
  logic [N_LISTEN-1:0] match_r;
  logic hit_nxt;
  logic [LISTEN_W-1:0] index_nxt;

  // Entries
  assign index = i_index[INDEX_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      if (i_add_en) begin
        valid_r[index] <= 1'b1;
      end
      if (i_del_en) begin
        valid_r[index] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_add_en) begin
      key_r[index] <= '{
          v6: i_entry.v6,
          local_ip: i_entry.local_ip,
          local_port: i_entry.local_port
      };
    end
  end

  // Compare
  assign search_key = '{v6: i_key.v6, local_ip: i_key.local_ip, local_port: i_key.local_port};

  always_comb begin
    for (int i = 0; i < N_LISTEN; i++) begin
      match[i] = valid_r[i] && (key_r[i] == search_key);
    end
  end

  always_ff @(posedge i_clk) begin
    match_r <= match;
  end

  // Lowest matching entry
  always_comb begin
    hit_nxt   = |match_r;
    index_nxt = '0;
    for (int i = N_LISTEN - 1; i >= 0; i--) begin
      if (match_r[i]) begin
        index_nxt = LISTEN_W'(i);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_hit   <= hit_nxt;
    o_index <= index_nxt;
  end

  // Checks
`ifndef SYNTHESIS
  a_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_add_en || i_del_en) |-> (int'(i_index) < N_LISTEN));
  a_one_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_add_en && i_del_en));
`endif

endmodule

// Listen table: family, local address and local port of each listener.
// Lookups compare their key with every entry at once, and an entry with the
// exact address wins over a wildcard entry (address zero) of the same port.
// LISTEN and UNLISTEN come one at a time. Their key is compared with every
// entry in a second set of comparators, and in the next cycle the answer is
// given and the table changes at the end of that cycle.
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

    input  logic                          i_cmd_valid,
    input  logic                          i_cmd_add,
    input  tuple_t                        i_cmd_key,
    output logic                          o_cmd_done,
    output listen_status_e                o_cmd_status,
    output logic           [LISTEN_W-1:0] o_cmd_index
);

  typedef struct packed {
    logic v6;
    ip_addr_t local_ip;
    logic [15:0] local_port;
  } listen_key_t;

  function automatic logic [LISTEN_W-1:0] lowest(input logic [N_LISTEN-1:0] v);
    logic [LISTEN_W-1:0] index;
    index = '0;
    for (int i = N_LISTEN - 1; i >= 0; i--) begin
      if (v[i]) begin
        index = LISTEN_W'(i);
      end
    end
    return index;
  endfunction

  logic [N_LISTEN-1:0] valid_r;
  logic [N_LISTEN-1:0] any_addr_r;
  listen_key_t [N_LISTEN-1:0] key_r;

  // Segment lookups
  listen_key_t search_key;
  logic [N_LISTEN-1:0] exact;
  logic [N_LISTEN-1:0] wild_match;
  logic [N_LISTEN-1:0] exact_r;
  logic [N_LISTEN-1:0] wild_match_r;

  assign search_key = '{v6: i_key.v6, local_ip: i_key.local_ip, local_port: i_key.local_port};

  always_comb begin
    for (int i = 0; i < N_LISTEN; i++) begin
      exact[i] = valid_r[i] && !any_addr_r[i] && (key_r[i] == search_key);
      wild_match[i] = valid_r[i] && any_addr_r[i] && (key_r[i].v6 == search_key.v6) &&
          (key_r[i].local_port == search_key.local_port);
    end
  end

  always_ff @(posedge i_clk) begin
    exact_r <= exact;
    wild_match_r <= wild_match;
  end

  always_ff @(posedge i_clk) begin
    o_hit   <= (exact_r != '0) || (wild_match_r != '0);
    o_index <= (exact_r != '0) ? lowest(exact_r) : lowest(wild_match_r);
  end

  // Commands: compare
  logic cmd_valid_r;
  logic cmd_add_r;
  listen_key_t cmd_key_r;
  listen_key_t cmd_key;
  logic [N_LISTEN-1:0] same_r;
  logic [N_LISTEN-1:0] free_r;

  assign cmd_key = '{
          v6: i_cmd_key.v6,
          local_ip: i_cmd_key.local_ip,
          local_port: i_cmd_key.local_port
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_valid_r <= 1'b0;
    end else begin
      cmd_valid_r <= i_cmd_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cmd_valid) begin
      cmd_add_r <= i_cmd_add;
      cmd_key_r <= cmd_key;
      for (int i = 0; i < N_LISTEN; i++) begin
        same_r[i] <= valid_r[i] && (key_r[i] == cmd_key);
      end
      free_r <= ~valid_r;
    end
  end

  // Commands: decide and write
  listen_status_e cmd_status;
  logic [LISTEN_W-1:0] cmd_index;
  logic add_en;
  logic del_en;

  always_comb begin
    if (cmd_add_r) begin
      cmd_index = lowest(free_r);
      if (same_r != '0) begin
        cmd_status = LS_IN_USE;
      end else if (free_r == '0) begin
        cmd_status = LS_FULL;
      end else begin
        cmd_status = LS_OK;
      end
    end else begin
      cmd_index  = lowest(same_r);
      cmd_status = (same_r != '0) ? LS_OK : LS_NOT_LISTENING;
    end
  end

  assign add_en = cmd_valid_r && cmd_add_r && (cmd_status == LS_OK);
  assign del_en = cmd_valid_r && !cmd_add_r && (cmd_status == LS_OK);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      if (add_en) begin
        valid_r[cmd_index[INDEX_W-1:0]] <= 1'b1;
      end
      if (del_en) begin
        valid_r[cmd_index[INDEX_W-1:0]] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (add_en) begin
      key_r[cmd_index[INDEX_W-1:0]] <= cmd_key_r;
      any_addr_r[cmd_index[INDEX_W-1:0]] <= (cmd_key_r.local_ip == '0);
    end
  end

  assign o_cmd_done   = cmd_valid_r;
  assign o_cmd_status = cmd_status;
  assign o_cmd_index  = cmd_index;

  // Checks
`ifndef SYNTHESIS
  a_one_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_valid |-> !cmd_valid_r);
  a_listener_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_valid_r |-> $onehot0(same_r));
  a_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (add_en || del_en) |-> (int'(cmd_index) < N_LISTEN));
  a_add_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      add_en |-> !valid_r[cmd_index[INDEX_W-1:0]]);
`endif

endmodule

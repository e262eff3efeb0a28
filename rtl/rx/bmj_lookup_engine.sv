// Insert and delete engine of the connection lookup.
// One command is handled at a time in rounds of hash, read, compare and decide,
// and every round reads the four candidate slots of its key at once. An insert
// that finds no free candidate kicks a victim into the stash and runs another
// round for the victim, and after KICK_LIMIT kicks the homeless key goes to the
// CAM. Each table change happens at one clock edge, and the last change of a
// command happens at the edge that raises its response.
module bmj_lookup_engine
  import bmj_pkg::*;
#(
    parameter int INDEX_W = 12,
    parameter int KICK_LIMIT = 16,
    parameter logic [CUCKOO_WAYS-1:0][31:0] WAY_SEEDS = '0,
    parameter logic [CUCKOO_WAYS-1:0][15:0] WAY_ROTATES = '0,
    localparam int CAM_INDEX_W = width_of(CAM_DEPTH),
    localparam int HASH_COUNT_W = $clog2(CUCKOO_WAYS * (1 << INDEX_W) + 1),
    localparam int CAM_COUNT_W = $clog2(CAM_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    input  logic         i_cmd_valid,
    output logic         o_cmd_ready,
    input  lookup_cmd_t  i_cmd,
    output logic         o_resp_valid,
    output lookup_resp_t o_resp,

    // Way read and write ports
    input  logic                                    i_port_busy,
    output logic                                    o_rd_en,
    output logic     [CUCKOO_WAYS-1:0][INDEX_W-1:0] o_index,
    input  logic     [CUCKOO_WAYS-1:0]              i_rd_valid,
    input  tuple_t   [CUCKOO_WAYS-1:0]              i_rd_tuple,
    input  conn_id_t [CUCKOO_WAYS-1:0]              i_rd_conn,
    input  inc_t     [CUCKOO_WAYS-1:0]              i_rd_inc,
    output logic     [CUCKOO_WAYS-1:0]              o_wr_en,
    output logic                                    o_wr_valid,
    output tuple_t                                  o_wr_tuple,
    output conn_id_t                                o_wr_conn,
    output inc_t                                    o_wr_inc,

    // Overflow CAM
    output tuple_t                     o_key,
    input  logic                       i_cam_hit,
    input  logic     [CAM_INDEX_W-1:0] i_cam_index,
    input  conn_id_t                   i_cam_conn,
    input  inc_t                       i_cam_inc,
    input  logic                       i_cam_full,
    input  logic     [CAM_INDEX_W-1:0] i_cam_free_index,
    output logic                       o_cam_wr_en,
    output logic     [CAM_INDEX_W-1:0] o_cam_wr_index,
    output logic                       o_cam_clr_en,
    output logic     [CAM_INDEX_W-1:0] o_cam_clr_index,

    // Stash, which always holds the key the engine is moving
    output logic     o_stash_valid,
    output conn_id_t o_key_conn,
    output inc_t     o_key_inc,

    // Listen table
    output logic                          o_listen_valid,
    output logic                          o_listen_add,
    input  logic                          i_listen_done,
    input  listen_status_e                i_listen_status,
    input  logic           [LISTEN_W-1:0] i_listen_index,

    // Entries in use
    output logic [HASH_COUNT_W-1:0] o_hash_count,
    output logic [ CAM_COUNT_W-1:0] o_cam_count
);

  localparam int WAY_W = width_of(CUCKOO_WAYS);
  localparam int KICK_W = $clog2(KICK_LIMIT + 1);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_LISTEN,
    ST_LISTEN_WAIT,
    ST_HASH,
    ST_READ,
    ST_WAIT,
    ST_CHECK,
    ST_DECIDE
  } state_e;

  state_e state_r;
  state_e state_nxt;

  lookup_op_e op_r;
  conn_id_t cmd_conn_r;
  inc_t cmd_inc_r;

  tuple_t key_r;
  conn_id_t key_conn_r;
  inc_t key_inc_r;
  logic stash_valid_r;
  logic [KICK_W-1:0] kicks_r;
  logic [WAY_W-1:0] victim_way_r;
  logic [CUCKOO_WAYS-1:0][INDEX_W-1:0] hash;
  logic [CUCKOO_WAYS-1:0][INDEX_W-1:0] index_r;

  logic [CUCKOO_WAYS-1:0] match_r;
  logic [CUCKOO_WAYS-1:0] owner_r;
  logic [CUCKOO_WAYS-1:0] empty_r;
  tuple_t victim_tuple_r;
  conn_id_t victim_conn_r;
  inc_t victim_inc_r;

  logic resp_valid_r;
  lookup_resp_t resp_r;

  logic cmd_fire;
  logic first_round;
  logic present;
  logic any_empty;
  logic [WAY_W-1:0] empty_way;
  logic cam_owner;

  // Decisions of the decide state
  logic done;
  logic ok;
  logic place;
  logic [WAY_W-1:0] place_way;
  logic kick;
  logic to_cam;
  logic way_delete;
  logic cam_delete;

  assign cmd_fire = i_cmd_valid && o_cmd_ready;
  assign o_cmd_ready = i_init_done && (state_r == ST_IDLE);

  // Candidate slots
  for (genvar w = 0; w < CUCKOO_WAYS; w++) begin : g_hash
    bmj_hash #(
        .OUT_W (INDEX_W),
        .SEED  (WAY_SEEDS[w]),
        .ROTATE(int'(WAY_ROTATES[w]))
    ) u_hash (
        .i_key (key_r),
        .o_hash(hash[w])
    );
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_HASH) begin
      index_r <= hash;
    end
  end

  // Candidate compare
  always_ff @(posedge i_clk) begin
    if (state_r == ST_CHECK) begin
      for (int w = 0; w < CUCKOO_WAYS; w++) begin
        match_r[w] <= i_rd_valid[w] && (i_rd_tuple[w] == key_r);
        owner_r[w] <= (i_rd_conn[w] == cmd_conn_r) && (i_rd_inc[w] == cmd_inc_r);
        empty_r[w] <= !i_rd_valid[w];
      end
      victim_tuple_r <= i_rd_tuple[victim_way_r];
      victim_conn_r  <= i_rd_conn[victim_way_r];
      victim_inc_r   <= i_rd_inc[victim_way_r];
    end
  end

  // Decide
  assign first_round = (kicks_r == '0) && !stash_valid_r;
  assign present = (|match_r) || i_cam_hit;
  assign any_empty = |empty_r;
  assign cam_owner = (i_cam_conn == cmd_conn_r) && (i_cam_inc == cmd_inc_r);

  always_comb begin
    empty_way = '0;
    for (int w = CUCKOO_WAYS - 1; w >= 0; w--) begin
      if (empty_r[w]) begin
        empty_way = WAY_W'(w);
      end
    end
  end

  // An insert that finds its four candidates taken while the CAM is full fails
  // before any kick. Starting kicks only with a free CAM entry means a chain
  // always ends with its key placed, so a failed insert never changes the table.
  always_comb begin
    done = 1'b0;
    ok = 1'b0;
    place = 1'b0;
    place_way = empty_way;
    kick = 1'b0;
    to_cam = 1'b0;
    way_delete = 1'b0;
    cam_delete = 1'b0;
    if (state_r == ST_DECIDE) begin
      if (op_r == LK_DELETE) begin
        done = 1'b1;
        if (|(match_r & owner_r)) begin
          ok = 1'b1;
          way_delete = 1'b1;
        end else if (i_cam_hit && cam_owner) begin
          ok = 1'b1;
          cam_delete = 1'b1;
        end
      end else if (first_round && present) begin
        done = 1'b1;
      end else if (any_empty) begin
        done  = 1'b1;
        ok    = 1'b1;
        place = 1'b1;
      end else if (first_round && i_cam_full) begin
        done = 1'b1;
      end else if (int'(kicks_r) == KICK_LIMIT) begin
        done   = 1'b1;
        ok     = 1'b1;
        to_cam = 1'b1;
      end else begin
        kick = 1'b1;
        place_way = victim_way_r;
      end
    end
  end

  // Way writes
  always_comb begin
    o_wr_en = '0;
    if (place || kick) begin
      o_wr_en[place_way] = 1'b1;
    end
    if (way_delete) begin
      o_wr_en = match_r & owner_r;
    end
  end

  assign o_wr_valid = !way_delete;
  assign o_wr_tuple = key_r;
  assign o_wr_conn = key_conn_r;
  assign o_wr_inc = key_inc_r;
  assign o_rd_en = (state_r == ST_READ) && !i_port_busy;
  assign o_index = index_r;

  // CAM writes
  assign o_cam_wr_en = to_cam;
  assign o_cam_wr_index = i_cam_free_index;
  assign o_cam_clr_en = cam_delete;
  assign o_cam_clr_index = i_cam_index;

  // Listen table, which answers in the cycle after the command and changes at
  // the edge that raises the response
  logic listen_answer;

  assign o_listen_valid = (state_r == ST_LISTEN);
  assign o_listen_add   = (op_r == LK_LISTEN_ADD);
  assign listen_answer  = (state_r == ST_LISTEN_WAIT) && i_listen_done;

  // State
  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      ST_IDLE: begin
        if (cmd_fire) begin
          state_nxt = (i_cmd.op == LK_INSERT || i_cmd.op == LK_DELETE) ? ST_HASH : ST_LISTEN;
        end
      end
      ST_LISTEN: state_nxt = ST_LISTEN_WAIT;
      ST_LISTEN_WAIT: begin
        if (i_listen_done) begin
          state_nxt = ST_IDLE;
        end
      end
      ST_HASH:   state_nxt = ST_READ;
      ST_READ: begin
        if (o_rd_en) begin
          state_nxt = ST_WAIT;
        end
      end
      ST_WAIT:   state_nxt = ST_CHECK;
      ST_CHECK:  state_nxt = ST_DECIDE;
      ST_DECIDE: state_nxt = kick ? ST_HASH : ST_IDLE;
      default:   state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      stash_valid_r <= 1'b0;
      kicks_r <= '0;
      victim_way_r <= '0;
      resp_valid_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      resp_valid_r <= done || listen_answer;
      if (cmd_fire) begin
        kicks_r <= '0;
      end else if (kick) begin
        kicks_r <= kicks_r + 1'b1;
      end
      if (kick) begin
        stash_valid_r <= 1'b1;
        victim_way_r  <= victim_way_r + 1'b1;
      end else if (done) begin
        stash_valid_r <= 1'b0;
      end
    end
  end

  // Command and moving key
  always_ff @(posedge i_clk) begin
    if (cmd_fire) begin
      op_r <= i_cmd.op;
      cmd_conn_r <= i_cmd.conn;
      cmd_inc_r <= i_cmd.inc;
      key_r <= i_cmd.tuple;
      key_conn_r <= i_cmd.conn;
      key_inc_r <= i_cmd.inc;
    end else if (kick) begin
      key_r <= victim_tuple_r;
      key_conn_r <= victim_conn_r;
      key_inc_r <= victim_inc_r;
    end
  end

  // Response
  always_ff @(posedge i_clk) begin
    if (done || listen_answer) begin
      resp_r.op <= op_r;
      resp_r.ok <= listen_answer ? (i_listen_status == LS_OK) : ok;
      resp_r.conn <= cmd_conn_r;
      resp_r.inc <= cmd_inc_r;
      resp_r.listen_status <= listen_answer ? i_listen_status : LS_OK;
      resp_r.listen_idx <= listen_answer ? i_listen_index : '0;
      resp_r.full <= !listen_answer && op_r == LK_INSERT && !ok && !(first_round && present);
    end
  end

  assign o_resp_valid = resp_valid_r;
  assign o_resp = resp_r;

  // Entries in use. A kick only swaps the key in a slot, and a key that
  // goes to the CAM leaves the stash, not a way.
  logic [HASH_COUNT_W-1:0] hash_count_r;
  logic [ CAM_COUNT_W-1:0] cam_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hash_count_r <= '0;
      cam_count_r  <= '0;
    end else begin
      hash_count_r <= hash_count_r + HASH_COUNT_W'(place) - HASH_COUNT_W'(way_delete);
      cam_count_r  <= cam_count_r + CAM_COUNT_W'(to_cam) - CAM_COUNT_W'(cam_delete);
    end
  end

  assign o_hash_count = hash_count_r;
  assign o_cam_count = cam_count_r;

  assign o_key = key_r;
  assign o_stash_valid = stash_valid_r;
  assign o_key_conn = key_conn_r;
  assign o_key_inc = key_inc_r;

  // Checks
`ifndef SYNTHESIS
  localparam int ROUND_CYCLES = 7;
  localparam int RESP_BOUND = (KICK_LIMIT + 1) * ROUND_CYCLES + 2;

  int outstanding_r;
  int busy_cycles_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= 0;
      busy_cycles_r <= 0;
    end else begin
      outstanding_r <= outstanding_r + int'(cmd_fire) - int'(o_resp_valid);
      busy_cycles_r <= (state_r == ST_IDLE) ? 0 : busy_cycles_r + 1;
    end
  end

  a_cmd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_cmd_valid && !o_cmd_ready) |=> (i_cmd_valid && $stable(
      i_cmd
  )));
  a_one_cmd_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_fire |-> (outstanding_r == 0) || o_resp_valid);
  a_resp_for_cmd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_resp_valid |-> (outstanding_r == 1));
  a_resp_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_cycles_r < RESP_BOUND);
  a_read_free_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_en |-> !i_port_busy);
  a_stash_in_insert :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stash_valid_r |-> (op_r == LK_INSERT) && (state_r != ST_IDLE) && (state_r != ST_LISTEN) &&
      (state_r != ST_LISTEN_WAIT));
  a_stash_after_kick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stash_valid_r |-> (kicks_r != '0));
  a_listen_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_listen_done |-> (state_r == ST_LISTEN_WAIT));
  a_kick_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(kicks_r) <= KICK_LIMIT);
  a_cam_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cam_wr_en |-> !i_cam_full);
  a_cam_from_stash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cam_wr_en |-> stash_valid_r);
  a_one_way_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_wr_en));
  a_hash_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(place && int'(hash_count_r) == CUCKOO_WAYS * (1 << INDEX_W)) &&
      !(way_delete && hash_count_r == '0));
  a_cam_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(to_cam && int'(cam_count_r) == CAM_DEPTH) && !(cam_delete && cam_count_r == '0));
  a_no_duplicate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == ST_DECIDE) |-> $onehot0(
      {match_r, i_cam_hit}
  ));
`endif

endmodule

// Connection lookup: 4-way cuckoo hash with an overflow CAM, a stash and a listen table.
// A lookup hashes its key in stage 1, then in stage 2 reads the four ways and compares
// the CAM, the stash and the listen table, so it sees every source as it stood before
// the edge that ends stage 2. The insert and delete engine reads the ways only in
// cycles with no lookup in stage 2, and makes each table change together with its
// response at one edge, so a key being moved is always in exactly one place. A change
// is seen by every lookup whose i_seg_valid is at most two cycles before o_resp_valid
// of its command, and a kick can show an inserted key to earlier lookups too.
module bmj_lookup
  import bmj_pkg::*;
#(
    parameter  int N_CONN       = 8192,
    parameter  int N_LISTEN     = 64,
    localparam int HASH_COUNT_W = $clog2(CUCKOO_WAYS * (1 << width_of(N_CONN / 2)) + 1),
    localparam int CAM_COUNT_W  = $clog2(CAM_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    output logic o_init_done,
    input logic i_seg_valid,
    input rx_seg_t i_seg,
    output logic o_event_valid,
    output rx_event_t o_event,
    input logic i_cmd_valid,
    output logic o_cmd_ready,
    input lookup_cmd_t i_cmd,
    output logic o_resp_valid,
    output lookup_resp_t o_resp,
    output logic [HASH_COUNT_W-1:0] o_hash_count,
    output logic [CAM_COUNT_W-1:0] o_cam_count
);

  localparam int WAY_DEPTH = 1 << width_of(N_CONN / 2);
  localparam int INDEX_W = width_of(WAY_DEPTH);
  localparam int KICK_LIMIT = 16;
  localparam int CAM_INDEX_W = width_of(CAM_DEPTH);
  localparam int SEG_DEPTH = 4;
  localparam int SEG_PTR_W = width_of(SEG_DEPTH);
  localparam logic [CUCKOO_WAYS-1:0][31:0] WAY_SEEDS = {
    32'h9E37_79B9, 32'h7F4A_7C15, 32'hC2B2_AE35, 32'h2545_F491
  };
  // A CRC from any seed is one linear map of the key plus a constant, so seeds
  // alone would give the four ways the same collisions. Each way rotates the key
  // by its own quarter of the key width first, which gives it a map of its own.
  localparam int KEY_W = $bits(tuple_t);
  localparam logic [CUCKOO_WAYS-1:0][15:0] WAY_ROTATES = {
    16'(3 * KEY_W / 4), 16'(KEY_W / 2), 16'(KEY_W / 4), 16'd0
  };

  typedef struct packed {
    logic valid;
    tuple_t tuple;
    conn_id_t conn;
    inc_t inc;
  } way_entry_t;

  localparam int ENTRY_W = $bits(way_entry_t);

  // Initialization sweep
  logic init_done_r;
  logic [INDEX_W-1:0] sweep_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r   <= 1'b0;
      sweep_index_r <= '0;
    end else if (!init_done_r) begin
      sweep_index_r <= sweep_index_r + 1'b1;
      if (int'(sweep_index_r) == WAY_DEPTH - 1) begin
        init_done_r <= 1'b1;
      end
    end
  end

  assign o_init_done = init_done_r;

  // Lookup pipeline control
  logic [SEG_PTR_W-1:0] seg_wr_ptr_r;
  logic s1_valid_r;
  logic s1_live_r;
  logic [SEG_PTR_W-1:0] s1_ptr_r;
  tuple_t s1_key_r;
  logic s2_valid_r;
  logic s2_live_r;
  logic [SEG_PTR_W-1:0] s2_ptr_r;
  tuple_t s2_key_r;
  logic [CUCKOO_WAYS-1:0][INDEX_W-1:0] s2_index_r;
  logic s3_valid_r;
  logic s3_live_r;
  logic [SEG_PTR_W-1:0] s3_ptr_r;
  tuple_t s3_key_r;
  logic s3_stash_hit_r;
  conn_id_t s3_stash_conn_r;
  inc_t s3_stash_inc_r;
  logic s4_valid_r;
  logic s4_live_r;
  logic [SEG_PTR_W-1:0] s4_ptr_r;
  tuple_t s4_key_r;
  logic s4_stash_hit_r;
  conn_id_t s4_stash_conn_r;
  inc_t s4_stash_inc_r;
  logic s5_valid_r;
  logic s5_live_r;
  logic [SEG_PTR_W-1:0] s5_ptr_r;
  logic [CUCKOO_WAYS-1:0] s5_way_hit_r;
  conn_id_t [CUCKOO_WAYS-1:0] s5_way_conn_r;
  inc_t [CUCKOO_WAYS-1:0] s5_way_inc_r;
  logic s5_cam_hit_r;
  conn_id_t s5_cam_conn_r;
  inc_t s5_cam_inc_r;
  logic s5_stash_hit_r;
  conn_id_t s5_stash_conn_r;
  inc_t s5_stash_inc_r;
  logic s5_listen_hit_r;
  logic [LISTEN_W-1:0] s5_listen_index_r;
  logic event_valid_r;
  logic event_hit_nxt;
  conn_id_t event_conn_nxt;
  inc_t event_inc_nxt;
  logic event_listen_hit_nxt;
  logic event_hit_r;
  conn_id_t event_conn_r;
  inc_t event_inc_r;
  logic event_listen_hit_r;
  logic [LISTEN_W-1:0] event_listen_index_r;

  // Engine and table signals
  logic [CUCKOO_WAYS-1:0][INDEX_W-1:0] lk_hash;
  logic eng_rd_en;
  logic [CUCKOO_WAYS-1:0][INDEX_W-1:0] eng_index;
  logic [CUCKOO_WAYS-1:0] eng_wr_en;
  logic eng_wr_valid;
  tuple_t eng_wr_tuple;
  conn_id_t eng_wr_conn;
  inc_t eng_wr_inc;
  way_entry_t [CUCKOO_WAYS-1:0] way_rd_data;
  logic [CUCKOO_WAYS-1:0] way_rd_valid;
  tuple_t [CUCKOO_WAYS-1:0] way_rd_tuple;
  conn_id_t [CUCKOO_WAYS-1:0] way_rd_conn;
  inc_t [CUCKOO_WAYS-1:0] way_rd_inc;
  tuple_t eng_key;
  conn_id_t eng_key_conn;
  inc_t eng_key_inc;
  logic stash_valid;
  logic cam_lk_hit;
  conn_id_t cam_lk_conn;
  inc_t cam_lk_inc;
  logic cam_eng_hit;
  logic [CAM_INDEX_W-1:0] cam_eng_index;
  conn_id_t cam_eng_conn;
  inc_t cam_eng_inc;
  logic cam_full;
  logic [CAM_INDEX_W-1:0] cam_free_index;
  logic cam_wr_en;
  logic [CAM_INDEX_W-1:0] cam_wr_index;
  logic cam_clr_en;
  logic [CAM_INDEX_W-1:0] cam_clr_index;
  logic listen_cmd_valid;
  logic listen_cmd_add;
  logic listen_done;
  listen_status_e listen_status;
  logic [LISTEN_W-1:0] listen_index;
  logic listen_hit;
  logic [LISTEN_W-1:0] listen_hit_index;

  // Segment store
  // The segment waits in a small RAM while its key goes through the stages,
  // and is read in stage 5 so that it appears with the event in stage 6.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seg_wr_ptr_r <= '0;
    end else if (i_seg_valid) begin
      seg_wr_ptr_r <= seg_wr_ptr_r + 1'b1;
    end
  end

  bmj_ram_1r1w #(
      .WIDTH  ($bits(rx_seg_t)),
      .DEPTH  (SEG_DEPTH),
      .OUT_REG(0)
  ) u_seg_store (
      .i_clk    (i_clk),
      .i_wr_en  (i_seg_valid),
      .i_wr_addr(seg_wr_ptr_r),
      .i_wr_data(i_seg),
      .i_rd_en  (s5_valid_r),
      .i_rd_addr(s5_ptr_r),
      .o_rd_data(o_event.seg)
  );

  // Stage valids
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
      s5_valid_r <= 1'b0;
      event_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_seg_valid;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
      s5_valid_r <= s4_valid_r;
      event_valid_r <= s5_valid_r;
    end
  end

  // Stage 1: hash
  always_ff @(posedge i_clk) begin
    s1_live_r <= init_done_r;
    s1_ptr_r  <= seg_wr_ptr_r;
    s1_key_r  <= i_seg.tuple;
  end

  for (genvar w = 0; w < CUCKOO_WAYS; w++) begin : g_lk_hash
    bmj_hash #(
        .OUT_W (INDEX_W),
        .SEED  (WAY_SEEDS[w]),
        .ROTATE(int'(WAY_ROTATES[w]))
    ) u_hash (
        .i_key (s1_key_r),
        .o_hash(lk_hash[w])
    );
  end

  always_ff @(posedge i_clk) begin
    s2_live_r  <= s1_live_r;
    s2_ptr_r   <= s1_ptr_r;
    s2_key_r   <= s1_key_r;
    s2_index_r <= lk_hash;
  end

  // Stage 2: way read, CAM, stash and listen compare
  always_ff @(posedge i_clk) begin
    s3_live_r <= s2_live_r;
    s3_ptr_r <= s2_ptr_r;
    s3_key_r <= s2_key_r;
    s3_stash_hit_r <= stash_valid && (eng_key == s2_key_r);
    s3_stash_conn_r <= eng_key_conn;
    s3_stash_inc_r <= eng_key_inc;
  end

  // Stage 3: RAM read
  always_ff @(posedge i_clk) begin
    s4_live_r <= s3_live_r;
    s4_ptr_r <= s3_ptr_r;
    s4_key_r <= s3_key_r;
    s4_stash_hit_r <= s3_stash_hit_r;
    s4_stash_conn_r <= s3_stash_conn_r;
    s4_stash_inc_r <= s3_stash_inc_r;
  end

  // Stage 4: way compare
  always_ff @(posedge i_clk) begin
    s5_live_r <= s4_live_r;
    s5_ptr_r  <= s4_ptr_r;
    for (int w = 0; w < CUCKOO_WAYS; w++) begin
      s5_way_hit_r[w]  <= way_rd_valid[w] && (way_rd_tuple[w] == s4_key_r);
      s5_way_conn_r[w] <= way_rd_conn[w];
      s5_way_inc_r[w]  <= way_rd_inc[w];
    end
    s5_cam_hit_r <= cam_lk_hit;
    s5_cam_conn_r <= cam_lk_conn;
    s5_cam_inc_r <= cam_lk_inc;
    s5_stash_hit_r <= s4_stash_hit_r;
    s5_stash_conn_r <= s4_stash_conn_r;
    s5_stash_inc_r <= s4_stash_inc_r;
    s5_listen_hit_r <= listen_hit;
    s5_listen_index_r <= listen_hit_index;
  end

  // Stage 5: result
  // The sources never match together, so an OR of the gated owners selects.
  always_comb begin
    event_hit_nxt  = 1'b0;
    event_conn_nxt = '0;
    event_inc_nxt  = '0;
    for (int w = 0; w < CUCKOO_WAYS; w++) begin
      event_hit_nxt  = event_hit_nxt | s5_way_hit_r[w];
      event_conn_nxt = event_conn_nxt | (s5_way_hit_r[w] ? s5_way_conn_r[w] : '0);
      event_inc_nxt  = event_inc_nxt | (s5_way_hit_r[w] ? s5_way_inc_r[w] : '0);
    end
    event_hit_nxt = event_hit_nxt | s5_cam_hit_r | s5_stash_hit_r;
    event_conn_nxt = event_conn_nxt | (s5_cam_hit_r ? s5_cam_conn_r : '0)
        | (s5_stash_hit_r ? s5_stash_conn_r : '0);
    event_inc_nxt = event_inc_nxt | (s5_cam_hit_r ? s5_cam_inc_r : '0)
        | (s5_stash_hit_r ? s5_stash_inc_r : '0);
    // The listener is reported beside a connection hit too, for a SYN that
    // may reopen a connection in TIME_WAIT
    event_listen_hit_nxt = s5_live_r && s5_listen_hit_r;
    if (!s5_live_r) begin
      event_hit_nxt  = 1'b0;
      event_conn_nxt = '0;
      event_inc_nxt  = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    event_hit_r <= event_hit_nxt;
    event_conn_r <= event_conn_nxt;
    event_inc_r <= event_inc_nxt;
    event_listen_hit_r <= event_listen_hit_nxt;
    event_listen_index_r <= event_listen_hit_nxt ? s5_listen_index_r : '0;
  end

  assign o_event_valid = event_valid_r;
  assign o_event.hit = event_hit_r;
  assign o_event.conn = event_conn_r;
  assign o_event.inc = event_inc_r;
  assign o_event.listen_hit = event_listen_hit_r;
  assign o_event.listen_idx = event_listen_index_r;

  // Cuckoo ways
  // A lookup owns the read ports in its stage 2, two cycles after i_seg_valid.
  // Lookups are at least two cycles apart, so the engine waits at most one cycle.
  for (genvar w = 0; w < CUCKOO_WAYS; w++) begin : g_way
    way_entry_t wr_data;
    logic wr_en;
    logic [INDEX_W-1:0] wr_index;

    assign wr_en = !init_done_r || eng_wr_en[w];
    assign wr_index = init_done_r ? eng_index[w] : sweep_index_r;
    assign wr_data = '{
            valid: init_done_r && eng_wr_valid,
            tuple: eng_wr_tuple,
            conn: eng_wr_conn,
            inc: eng_wr_inc
        };

    bmj_ram_1r1w #(
        .WIDTH  (ENTRY_W),
        .DEPTH  (WAY_DEPTH),
        .OUT_REG(1)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (wr_en),
        .i_wr_addr(wr_index),
        .i_wr_data(wr_data),
        .i_rd_en  (s2_valid_r || eng_rd_en),
        .i_rd_addr(s2_valid_r ? s2_index_r[w] : eng_index[w]),
        .o_rd_data(way_rd_data[w])
    );

    assign way_rd_valid[w] = way_rd_data[w].valid;
    assign way_rd_tuple[w] = way_rd_data[w].tuple;
    assign way_rd_conn[w]  = way_rd_data[w].conn;
    assign way_rd_inc[w]   = way_rd_data[w].inc;
  end

  // Overflow CAM
  bmj_lookup_cam #(
      .DEPTH(CAM_DEPTH)
  ) u_cam (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_lk_key    (s2_key_r),
      .o_lk_hit    (cam_lk_hit),
      .o_lk_conn   (cam_lk_conn),
      .o_lk_inc    (cam_lk_inc),
      .i_eng_key   (eng_key),
      .o_eng_hit   (cam_eng_hit),
      .o_eng_index (cam_eng_index),
      .o_eng_conn  (cam_eng_conn),
      .o_eng_inc   (cam_eng_inc),
      .o_full      (cam_full),
      .o_free_index(cam_free_index),
      .i_wr_en     (cam_wr_en),
      .i_wr_index  (cam_wr_index),
      .i_wr_key    (eng_key),
      .i_wr_conn   (eng_key_conn),
      .i_wr_inc    (eng_key_inc),
      .i_clr_en    (cam_clr_en),
      .i_clr_index (cam_clr_index)
  );

  // Listen table
  bmj_lookup_listen #(
      .N_LISTEN(N_LISTEN)
  ) u_listen (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_key       (s2_key_r),
      .o_hit       (listen_hit),
      .o_index     (listen_hit_index),
      .i_cmd_valid (listen_cmd_valid),
      .i_cmd_add   (listen_cmd_add),
      .i_cmd_key   (eng_key),
      .o_cmd_done  (listen_done),
      .o_cmd_status(listen_status),
      .o_cmd_index (listen_index)
  );

  // Insert and delete engine
  bmj_lookup_engine #(
      .INDEX_W    (INDEX_W),
      .KICK_LIMIT (KICK_LIMIT),
      .WAY_SEEDS  (WAY_SEEDS),
      .WAY_ROTATES(WAY_ROTATES)
  ) u_engine (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_init_done     (init_done_r),
      .i_cmd_valid     (i_cmd_valid),
      .o_cmd_ready     (o_cmd_ready),
      .i_cmd           (i_cmd),
      .o_resp_valid    (o_resp_valid),
      .o_resp          (o_resp),
      .i_port_busy     (s2_valid_r),
      .o_rd_en         (eng_rd_en),
      .o_index         (eng_index),
      .i_rd_valid      (way_rd_valid),
      .i_rd_tuple      (way_rd_tuple),
      .i_rd_conn       (way_rd_conn),
      .i_rd_inc        (way_rd_inc),
      .o_wr_en         (eng_wr_en),
      .o_wr_valid      (eng_wr_valid),
      .o_wr_tuple      (eng_wr_tuple),
      .o_wr_conn       (eng_wr_conn),
      .o_wr_inc        (eng_wr_inc),
      .o_key           (eng_key),
      .i_cam_hit       (cam_eng_hit),
      .i_cam_index     (cam_eng_index),
      .i_cam_conn      (cam_eng_conn),
      .i_cam_inc       (cam_eng_inc),
      .i_cam_full      (cam_full),
      .i_cam_free_index(cam_free_index),
      .o_cam_wr_en     (cam_wr_en),
      .o_cam_wr_index  (cam_wr_index),
      .o_cam_clr_en    (cam_clr_en),
      .o_cam_clr_index (cam_clr_index),
      .o_stash_valid   (stash_valid),
      .o_key_conn      (eng_key_conn),
      .o_key_inc       (eng_key_inc),
      .o_listen_valid  (listen_cmd_valid),
      .o_listen_add    (listen_cmd_add),
      .i_listen_done   (listen_done),
      .i_listen_status (listen_status),
      .i_listen_index  (listen_index),
      .o_hash_count    (o_hash_count),
      .o_cam_count     (o_cam_count)
  );

  // Checks
`ifndef SYNTHESIS
  a_fixed_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_seg_valid |-> ##LOOKUP_LATENCY o_event_valid);
  a_event_from_seg :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_event_valid |-> $past(
      i_seg_valid, LOOKUP_LATENCY
  ));
  a_seg_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_seg_valid |=> !i_seg_valid);
  a_port_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(s2_valid_r && eng_rd_en));
  a_no_cmd_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done_r |-> !o_cmd_ready);
  a_one_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s5_valid_r |-> $onehot0(
      {|s5_way_hit_r, s5_cam_hit_r, s5_stash_hit_r}
  ));
  a_ways_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s5_valid_r |-> $onehot0(s5_way_hit_r));
`endif

endmodule

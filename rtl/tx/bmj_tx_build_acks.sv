// ACK state table of bmj_tx_build
//
// We keep the newest ACK state of every connection that has a frame waiting
// on the transmit side, in a small table searched in parallel. A frame takes a
// reference in the cycle its command or ACK request leaves W, which is the
// cycle the entry is found or allocated, so an ACK state sent three cycles
// later by the next event of the connection always finds it. The mux patches
// departing frames from the entry and reports what each one carried. The
// entry also follows the connection's send edge on the wire, which is where
// the sequence number of a departing pure ACK or control segment goes.
module bmj_tx_build_acks
  import bmj_pkg::*;
  import bmj_tx_build_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_ackst_valid,
    input ack_state_t i_ackst,

    input logic i_take_valid,
    input logic i_take_store,
    input conn_id_t i_take_conn,
    input inc_t i_take_inc,
    input ack_fields_t i_take_fields,
    input logic i_take_new,
    input seq_t i_take_seq,
    output logic o_take_ok,
    output logic [ACKS_W-1:0] o_take_entry,

    input logic i_release_valid,
    input logic [ACKS_W-1:0] i_release_entry,
    input logic i_done_valid,
    input ack_done_t i_done,

    output ack_fields_t [ACKS_DEPTH-1:0] o_fresh,
    output logic [ACKS_DEPTH-1:0] o_sent_valid,
    output logic [ACKS_DEPTH-1:0][ACK_VER_W-1:0] o_sent_version,
    output seq_t [ACKS_DEPTH-1:0] o_sent_ack,
    output logic [ACKS_DEPTH-1:0][15:0] o_sent_wnd,
    output logic [ACKS_DEPTH-1:0] o_edge_valid,
    output seq_t [ACKS_DEPTH-1:0] o_edge
);

  function automatic logic ver_lt(input logic [ACK_VER_W-1:0] a, input logic [ACK_VER_W-1:0] b);
    logic [ACK_VER_W-1:0] diff;
    diff = a - b;
    return diff[ACK_VER_W-1];
  endfunction

  // Entries
  logic [ACKS_DEPTH-1:0] valid_r;
  conn_id_t [ACKS_DEPTH-1:0] conn_r;
  inc_t [ACKS_DEPTH-1:0] inc_r;
  logic [ACKS_DEPTH-1:0][ACKS_COUNT_W-1:0] count_r;
  ack_fields_t [ACKS_DEPTH-1:0] newest_r;
  ack_fields_t [ACKS_DEPTH-1:0] held_r;
  logic [ACKS_DEPTH-1:0] holding_r;
  logic [ACKS_DEPTH-1:0] sent_valid_r;
  logic [ACKS_DEPTH-1:0][ACK_VER_W-1:0] sent_version_r;
  seq_t [ACKS_DEPTH-1:0] sent_ack_r;
  logic [ACKS_DEPTH-1:0][15:0] sent_wnd_r;
  logic [ACKS_DEPTH-1:0][ACKS_COUNT_W-1:0] new_count_r;
  logic [ACKS_DEPTH-1:0] edge_valid_r;
  seq_t [ACKS_DEPTH-1:0] edge_r;

  // Search. A command or ACK request and the ACK state of the same event
  // arrive together, so one key serves both.
  conn_id_t key_conn;
  inc_t key_inc;
  logic [ACKS_DEPTH-1:0] match;
  logic hit;
  logic [ACKS_W-1:0] hit_entry;
  logic free_any;
  logic [ACKS_W-1:0] free_entry;

  assign key_conn = i_take_valid ? i_take_conn : i_ackst.conn;
  assign key_inc  = i_take_valid ? i_take_inc : i_ackst.inc;

  always_comb begin
    hit = 1'b0;
    hit_entry = '0;
    free_any = 1'b0;
    free_entry = '0;
    for (int e = 0; e < ACKS_DEPTH; e++) begin
      match[e] = valid_r[e] && conn_r[e] == key_conn && inc_r[e] == key_inc;
      if (match[e]) begin
        hit = 1'b1;
        hit_entry = hit_entry | ACKS_W'(e);
      end
    end
    for (int e = ACKS_DEPTH - 1; e >= 0; e--) begin
      if (!valid_r[e]) begin
        free_any   = 1'b1;
        free_entry = ACKS_W'(e);
      end
    end
  end

  assign o_take_ok = hit || free_any;
  assign o_take_entry = hit ? hit_entry : free_entry;

  // Fields of the ACK state message
  ack_fields_t ackst_fields;

  assign ackst_fields.version = i_ackst.version;
  assign ackst_fields.ack = i_ackst.ack;
  assign ackst_fields.wnd = i_ackst.wnd;
  assign ackst_fields.tsecr = i_ackst.tsecr;
  assign ackst_fields.ece = i_ackst.ece;

  // Reference counts
  logic [ACKS_DEPTH-1:0] take;
  logic [ACKS_DEPTH-1:0] alloc;
  logic [ACKS_DEPTH-1:0] done_here;
  logic [ACKS_DEPTH-1:0][ACKS_COUNT_W-1:0] count_nxt;

  always_comb begin
    for (int e = 0; e < ACKS_DEPTH; e++) begin
      take[e] = i_take_valid && o_take_ok && o_take_entry == ACKS_W'(e);
      alloc[e] = take[e] && !hit;
      done_here[e] = i_done_valid && i_done.entry == ACKS_W'(e);
      count_nxt[e] = count_r[e] + ACKS_COUNT_W'(take[e]) -
          ACKS_COUNT_W'(i_release_valid && i_release_entry == ACKS_W'(e)) -
          ACKS_COUNT_W'(done_here[e]);
    end
  end

  // Send edge. New data of a connection leaves in sequence order, so the edge
  // is the start of the oldest new segment still waiting, and the end of the
  // last one that left once none waits. Until the entry has seen new data,
  // the sequence number a frame was built with is already the edge.
  logic [ACKS_DEPTH-1:0] take_new;
  logic [ACKS_DEPTH-1:0] done_new;

  always_comb begin
    for (int e = 0; e < ACKS_DEPTH; e++) begin
      take_new[e] = take[e] && i_take_new;
      done_new[e] = done_here[e] && i_done.new_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      new_count_r  <= '0;
      edge_valid_r <= '0;
    end else begin
      for (int e = 0; e < ACKS_DEPTH; e++) begin
        new_count_r[e] <= new_count_r[e] + ACKS_COUNT_W'(take_new[e]) -
            ACKS_COUNT_W'(done_new[e]);
        if (alloc[e]) begin
          edge_valid_r[e] <= take_new[e];
        end else if (take_new[e]) begin
          edge_valid_r[e] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ACKS_DEPTH; e++) begin
      if (done_new[e]) begin
        edge_r[e] <= i_done.seq_end;
      end else if (take_new[e] && (alloc[e] || new_count_r[e] == '0)) begin
        edge_r[e] <= i_take_seq;
      end
    end
  end

  assign o_edge_valid = edge_valid_r;
  assign o_edge = edge_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      count_r <= '0;
      holding_r <= '0;
      sent_valid_r <= '0;
    end else begin
      for (int e = 0; e < ACKS_DEPTH; e++) begin
        count_r[e] <= count_nxt[e];
        valid_r[e] <= count_nxt[e] != '0;
        if (alloc[e]) begin
          sent_valid_r[e] <= 1'b0;
          holding_r[e] <= i_ackst_valid && i_ackst.hold;
        end else if (count_nxt[e] == '0) begin
          holding_r[e] <= 1'b0;
        end else begin
          if (i_ackst_valid && match[e] && i_ackst.hold) begin
            holding_r[e] <= 1'b1;
          end
          // The held ACK has left with its own fields
          if (done_here[e] && i_done.own && i_done.version == held_r[e].version) begin
            holding_r[e] <= 1'b0;
          end
          if (done_here[e] && i_done.sent) begin
            sent_valid_r[e] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ACKS_DEPTH; e++) begin
      if (alloc[e]) begin
        conn_r[e] <= i_take_conn;
        inc_r[e] <= i_take_inc;
        newest_r[e] <= i_ackst_valid ? ackst_fields : i_take_fields;
        held_r[e] <= ackst_fields;
      end else if (i_ackst_valid && match[e]) begin
        newest_r[e] <= ackst_fields;
        if (i_ackst.hold) begin
          held_r[e] <= ackst_fields;
        end
      end

      // Last sent, kept as the newest of what left. The window goes with the
      // newest version, so a duplicate ACK can repeat the right edge on the wire.
      if (done_here[e] && i_done.sent) begin
        if (!sent_valid_r[e] || ver_lt(sent_version_r[e], i_done.version)) begin
          sent_version_r[e] <= i_done.version;
        end
        if (!sent_valid_r[e] || !ver_lt(i_done.version, sent_version_r[e])) begin
          sent_wnd_r[e] <= i_done.wnd;
        end
        if (!sent_valid_r[e] || seq_lt(sent_ack_r[e], i_done.ack)) begin
          sent_ack_r[e] <= i_done.ack;
        end
      end
    end
  end

  // Patch source: the held state while a CE-change ACK waits, else the newest
  always_comb begin
    for (int e = 0; e < ACKS_DEPTH; e++) begin
      o_fresh[e] = holding_r[e] ? held_r[e] : newest_r[e];
    end
  end

  assign o_sent_valid   = sent_valid_r;
  assign o_sent_version = sent_version_r;
  assign o_sent_ack     = sent_ack_r;
  assign o_sent_wnd     = sent_wnd_r;

  // Keys taken in the last three cycles, for the gap check
  logic [2:0] recent_valid_r;
  conn_id_t [2:0] recent_conn_r;
  inc_t [2:0] recent_inc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recent_valid_r <= '0;
    end else begin
      recent_valid_r <= {recent_valid_r[1:0], i_take_valid && i_take_store};
    end
  end

  always_ff @(posedge i_clk) begin
    recent_conn_r <= {recent_conn_r[1:0], i_take_conn};
    recent_inc_r  <= {recent_inc_r[1:0], i_take_inc};
  end

`ifndef SYNTHESIS
  logic recent_key;

  always_comb begin
    recent_key = 1'b0;
    for (int k = 0; k < 3; k++) begin
      if (recent_valid_r[k] && recent_conn_r[k] == i_ackst.conn &&
          recent_inc_r[k] == i_ackst.inc) begin
        recent_key = 1'b1;
      end
    end
  end

  a_take_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take_valid |-> o_take_ok);

  a_one_key :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_take_valid && i_ackst_valid) |->
      (i_ackst.conn == i_take_conn && i_ackst.inc == i_take_inc));

  a_one_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(match));

  // A segment command that left W in the last three cycles has its entry, so
  // the ACK state of the next event of its connection is kept
  a_gap_covered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_ackst_valid && recent_key) |-> hit);

  a_release_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release_valid |-> (valid_r[i_release_entry] && count_r[i_release_entry] != '0));

  a_done_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_valid |-> (valid_r[i_done.entry] && count_r[i_done.entry] != '0));

  a_new_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_done_valid && i_done.new_data) |-> (new_count_r[i_done.entry] != '0));

  // Waiting new data never outnumbers the entry's references
  logic new_over_count;

  always_comb begin
    new_over_count = 1'b0;
    for (int e = 0; e < ACKS_DEPTH; e++) begin
      if (new_count_r[e] > count_r[e]) begin
        new_over_count = 1'b1;
      end
    end
  end

  a_new_within_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !new_over_count);

  a_two_left_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_release_valid && i_done_valid && i_release_entry == i_done.entry) |->
      (int'(count_r[i_done.entry]) >= 2));
`endif

endmodule

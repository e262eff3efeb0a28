// Pacing calendar of the transmit scheduler
//
// A ring of 16 ns slots, each the head of a linked list of connections, filed
// by ideal departure. The walk follows the time input plus the fetch lead, one
// slot at a time, and hands each connection of a slot to the table pipeline.
// A slot costs two cycles plus one per connection in it, and inserts take one
// cycle each, so neither ever searches a RAM.
module bmj_tx_sched_cal
  import bmj_pkg::*;
  import bmj_tx_sched_pkg::*;
#(
    parameter  int N_CONN = 8192,
    parameter  int SLOTS  = 2048,
    localparam int ID_W   = width_of(N_CONN)
) (
    input logic i_clk,
    input logic i_rst_n,
    input pace_ns_t i_walk_ns,
    input logic i_insert_valid,
    input logic [ID_W-1:0] i_insert_id,
    input pace_ns_t i_insert_ns,
    output logic o_head_valid,
    output logic [ID_W-1:0] o_head_id,
    input logic i_pop
);

  localparam int SLOT_NUM_W = PACE_NS_W - 4;
  localparam int RING_W = $clog2(SLOTS);
  localparam int DUE_DEPTH = 8;
  localparam int DUE_COUNT_W = $clog2(DUE_DEPTH + 1);

  // A departure closer than this to the walk is filed NEAR_SLOTS + 1 ahead of
  // it instead, because the walk may pass a nearer slot while the insert is
  // still in its pipeline. It is released up to 80 ns late, well inside the lead.
  localparam int NEAR_SLOTS = 3;

  typedef logic [SLOT_NUM_W-1:0] slot_num_t;

  localparam slot_num_t NEAR_AHEAD = slot_num_t'(NEAR_SLOTS) + 1'b1;

  typedef struct packed {
    logic more;
    logic [ID_W-1:0] id;
  } link_t;

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_HEAD,
    WALK_LINK
  } walk_e;

  slot_num_t walk_slot_r;
  logic started_r;
  walk_e walk_state_r;
  logic [SLOTS-1:0] slot_valid_r;

  // Insert stage 0: place relative to the walk
  logic i0_valid_r;
  logic [ID_W-1:0] i0_id_r;
  pace_ns_t i0_ns_r;
  slot_num_t insert_slot;
  slot_num_t insert_dist;
  logic insert_near;
  logic insert_far;
  logic i1_valid_r;
  logic [ID_W-1:0] i1_id_r;
  logic [RING_W-1:0] i1_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      i0_valid_r <= 1'b0;
    end else begin
      i0_valid_r <= i_insert_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    i0_id_r <= i_insert_id;
    i0_ns_r <= i_insert_ns;
  end

  assign insert_slot = i0_ns_r[PACE_NS_W-1:4];
  assign insert_dist = insert_slot - walk_slot_r;
  assign insert_near = insert_dist[SLOT_NUM_W-1] || (int'(insert_dist) <= NEAR_SLOTS);
  assign insert_far = !insert_dist[SLOT_NUM_W-1] && (insert_dist >= slot_num_t'(SLOTS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      i1_valid_r <= 1'b0;
    end else begin
      i1_valid_r <= i0_valid_r;
    end
  end

  // A departure past the ring waits in the slot just behind the walk. It is
  // released early and the gate holds its segment until departure.
  always_ff @(posedge i_clk) begin
    i1_id_r <= i0_id_r;
    if (insert_near) begin
      i1_idx_r <= RING_W'(walk_slot_r + NEAR_AHEAD);
    end else if (insert_far) begin
      i1_idx_r <= RING_W'(walk_slot_r - 1'b1);
    end else begin
      i1_idx_r <= insert_slot[RING_W-1:0];
    end
  end

  // Insert stage 1 reads the slot head, stage 2 links in front of it
  logic i2_valid_r;
  logic [ID_W-1:0] i2_id_r;
  logic [RING_W-1:0] i2_idx_r;
  logic [ID_W-1:0] ins_head_rd;
  logic [ID_W-1:0] walk_head_rd;
  logic last_wr_valid_r;
  logic [RING_W-1:0] last_wr_idx_r;
  logic [ID_W-1:0] last_wr_id_r;
  link_t new_link;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      i2_valid_r <= 1'b0;
      last_wr_valid_r <= 1'b0;
    end else begin
      i2_valid_r <= i1_valid_r;
      last_wr_valid_r <= i2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    i2_id_r <= i1_id_r;
    i2_idx_r <= i1_idx_r;
    last_wr_idx_r <= i2_idx_r;
    last_wr_id_r <= i2_id_r;
  end

  // The RAM returns the old head when the previous insert wrote the same slot
  assign new_link.more = slot_valid_r[i2_idx_r];
  assign new_link.id = (last_wr_valid_r && last_wr_idx_r == i2_idx_r) ? last_wr_id_r : ins_head_rd;

  // Slot heads, one copy per reader
  logic walk_rd;
  logic link_rd;
  logic [ID_W-1:0] link_rd_id;
  link_t link_rd_data;

  bmj_ram_1r1w #(
      .WIDTH  (ID_W),
      .DEPTH  (SLOTS),
      .OUT_REG(0)
  ) u_head_insert (
      .i_clk    (i_clk),
      .i_wr_en  (i2_valid_r),
      .i_wr_addr(i2_idx_r),
      .i_wr_data(i2_id_r),
      .i_rd_en  (i1_valid_r),
      .i_rd_addr(i1_idx_r),
      .o_rd_data(ins_head_rd)
  );

  bmj_ram_1r1w #(
      .WIDTH  (ID_W),
      .DEPTH  (SLOTS),
      .OUT_REG(0)
  ) u_head_walk (
      .i_clk    (i_clk),
      .i_wr_en  (i2_valid_r),
      .i_wr_addr(i2_idx_r),
      .i_wr_data(i2_id_r),
      .i_rd_en  (walk_rd),
      .i_rd_addr(walk_slot_r[RING_W-1:0]),
      .o_rd_data(walk_head_rd)
  );

  bmj_ram_1r1w #(
      .WIDTH  ($bits(link_t)),
      .DEPTH  (N_CONN),
      .OUT_REG(0)
  ) u_link (
      .i_clk    (i_clk),
      .i_wr_en  (i2_valid_r),
      .i_wr_addr(i2_id_r),
      .i_wr_data(new_link),
      .i_rd_en  (link_rd),
      .i_rd_addr(link_rd_id),
      .o_rd_data(link_rd_data)
  );

  // Walk
  slot_num_t walk_lag;
  logic walk_due;
  logic walk_head_more_r;
  logic walk_emit;
  logic [ID_W-1:0] walk_emit_id;
  logic due_room;
  logic [DUE_COUNT_W-1:0] due_count;
  logic due_in_ready;

  assign walk_lag = i_walk_ns[PACE_NS_W-1:4] - walk_slot_r;
  assign walk_due = started_r && !walk_lag[SLOT_NUM_W-1];
  assign due_room = int'(due_count) <= DUE_DEPTH - 3;
  assign walk_rd = (walk_state_r == WALK_IDLE) && walk_due && due_room;

  always_comb begin
    walk_emit = 1'b0;
    walk_emit_id = walk_head_rd;
    link_rd = 1'b0;
    link_rd_id = walk_head_rd;
    if (due_room) begin
      if (walk_state_r == WALK_HEAD && walk_head_more_r) begin
        walk_emit = 1'b1;
        link_rd = 1'b1;
      end else if (walk_state_r == WALK_LINK && link_rd_data.more) begin
        walk_emit = 1'b1;
        walk_emit_id = link_rd_data.id;
        link_rd = 1'b1;
        link_rd_id = link_rd_data.id;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
      walk_slot_r <= '0;
      walk_state_r <= WALK_IDLE;
      walk_head_more_r <= 1'b0;
      slot_valid_r <= '0;
    end else begin
      if (!started_r) begin
        started_r <= 1'b1;
        walk_slot_r <= i_walk_ns[PACE_NS_W-1:4];
      end

      unique case (walk_state_r)
        WALK_IDLE: begin
          if (walk_rd) begin
            walk_head_more_r <= slot_valid_r[walk_slot_r[RING_W-1:0]];
            walk_state_r <= WALK_HEAD;
          end
        end
        WALK_HEAD: begin
          if (!walk_head_more_r) begin
            walk_slot_r  <= walk_slot_r + 1'b1;
            walk_state_r <= WALK_IDLE;
          end else if (walk_emit) begin
            walk_state_r <= WALK_LINK;
          end
        end
        WALK_LINK: begin
          if (!link_rd_data.more) begin
            walk_slot_r  <= walk_slot_r + 1'b1;
            walk_state_r <= WALK_IDLE;
          end
        end
        default: walk_state_r <= WALK_IDLE;
      endcase

      // The walk takes the whole list, and inserts never target its slot
      if (i2_valid_r) begin
        slot_valid_r[i2_idx_r] <= 1'b1;
      end
      if (walk_rd) begin
        slot_valid_r[walk_slot_r[RING_W-1:0]] <= 1'b0;
      end
    end
  end

  // Released connections
  bmj_fifo #(
      .WIDTH(ID_W),
      .DEPTH(DUE_DEPTH)
  ) u_due (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(walk_emit),
      .o_ready(due_in_ready),
      .i_data (walk_emit_id),
      .o_valid(o_head_valid),
      .i_ready(i_pop),
      .o_data (o_head_id),
      .o_count(due_count)
  );

  // Checks
`ifndef SYNTHESIS
  a_due_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_emit |-> due_in_ready);
  a_insert_not_walked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i2_valid_r && walk_rd) |-> (i2_idx_r != walk_slot_r[RING_W-1:0]));
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_head_valid);
`endif

endmodule

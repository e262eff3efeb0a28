// Queue-pair register map and internal records of the host interface
package bmj_host_pkg;
  import bmj_pkg::*;

  // Queue-pair register index, offset / 4 inside a queue pair's 64-byte window
  typedef enum logic [3:0] {
    QR_SQ_BASE_LO = 4'd0,
    QR_SQ_BASE_HI = 4'd1,
    QR_SQ_SIZE = 4'd2,
    QR_SQ_TAIL = 4'd3,
    QR_SQ_HEAD = 4'd4,
    QR_CQ_BASE_LO = 4'd5,
    QR_CQ_BASE_HI = 4'd6,
    QR_CQ_SIZE = 4'd7,
    QR_CQ_HEAD = 4'd8,
    QR_CQ_TAIL = 4'd9,
    QR_IRQ_VECTOR = 4'd10,
    QR_COAL_COUNT = 4'd11,
    QR_COAL_TIME = 4'd12,
    QR_IRQ_ARM = 4'd13,
    QR_QP_STATUS = 4'd14,
    QR_UNUSED = 4'd15
  } qp_reg_e;

  localparam int RING_POS_W = 16;
  localparam int RING_LOG2_W = 5;
  localparam int MAX_RING_LOG2 = 16;
  localparam int SQE_BYTES = 64;
  localparam int CQE_BYTES = 32;
  localparam int SQE_W = SQE_BYTES * 8;
  localparam logic [7:0] OP_SECOND_ENTRY = 8'h83;

  // Submission fetch chunks: four entries each, 8 KB of entry buffer in all
  localparam int CHUNK_ENTRIES = 4;
  localparam int N_CHUNK = 32;
  localparam int CHUNK_W = 5;
  localparam int SLOT_IDX_W = 7;

  typedef logic [RING_POS_W-1:0] ring_idx_t;
  typedef logic [RING_LOG2_W-1:0] ring_log2_t;

  // Register write, with a bit mask built from wstrb
  typedef struct packed {
    qp_id_t qp;
    qp_reg_e idx;
    logic [31:0] data;
    logic [31:0] mask;
  } qp_wr_t;

  typedef struct packed {
    qp_id_t  qp;
    qp_reg_e idx;
  } qp_rd_t;

  // Filled chunk offered to the dispatcher
  typedef struct packed {
    qp_id_t qp;
    logic [2:0] count;
    ring_idx_t first;
    logic err;
    logic stale;
  } chunk_info_t;

  // Chunk hand-back from the dispatcher; rewind moves SQ_HEAD back to idx.
  // A rewind with hold_own or hold_raw leaves the queue pair unfetched until
  // its own completion list, or RAW_QP's, has room again.
  typedef struct packed {
    logic rewind;
    ring_idx_t idx;
    logic need_pair;
    logic hold_own;
    logic hold_raw;
  } chunk_release_t;

  // Sizes above 16 are held as 16
  function automatic ring_log2_t clamp_log2(input logic [RING_LOG2_W-1:0] value);
    return (int'(value) > MAX_RING_LOG2) ? RING_LOG2_W'(MAX_RING_LOG2) : value;
  endfunction

  function automatic ring_idx_t ring_mask(input ring_log2_t log2);
    logic [RING_POS_W:0] size;
    size = (RING_POS_W + 1)'(1) << log2;
    return RING_POS_W'(size - 1'b1);
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [31:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  // Occupancy counts of the units, read as status registers
  typedef struct packed {
    logic [15:0] free_conn;
    logic [15:0] lookup_hash;
    logic [7:0]  lookup_cam;
    logic [15:0] timer_used;
    logic [15:0] sched_used;
    logic [7:0]  rx_slots;
    logic [7:0]  rd_tags;
    logic [7:0]  wr_bursts;
  } status_t;

endpackage

// Receive ring and placement types
package bmj_rx_place_pkg;
  import bmj_pkg::*;

  // One posted buffer, as a range of sequence space mapped at addr
  typedef struct packed {
    host_addr_t addr;
    seq_t start;
    seq_t stop;
  } rbuf_t;

  // One DMA write of a placement
  typedef struct packed {
    host_addr_t  addr;
    logic [15:0] len;
    logic [10:0] fb_off;
  } piece_t;

  // Completion state a placement leaves behind until its last write response.
  // fin marks the placement of a FIN taken at rcv_nxt.
  typedef struct packed {
    conn_id_t conn;
    inc_t inc;
    qp_id_t qp;
    seq_t rcv_nxt;
    logic err;
    logic fin;
  } edge_t;

  // Negotiated options of a STATE entry with value 0 = 3, kept in the ring
  // word without the bits that are always 0 ([31:16] MSS, [15:8] window
  // scales, [4:2] ECN, SACK and timestamps)
  typedef logic [26:0] options_t;

  // The dropped bits are 0 by definition
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic options_t pack_options(input logic [31:0] value);
    return {value[31:8], value[4:2]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [31:0] unpack_options(input options_t options);
    return {options[26:3], 3'd0, options[2:0], 2'd0};
  endfunction

  // Ring pipeline operations
  typedef enum logic [3:0] {
    RING_IDLE = 4'd0,
    RING_EDGE = 4'd1,
    RING_BARRIER = 4'd2,
    RING_CPL = 4'd3,
    RING_POST = 4'd4,
    RING_PLACE = 4'd5,
    RING_OFFER = 4'd6,
    RING_CLOSE = 4'd7,
    RING_DRAINED = 4'd8
  } ring_op_e;

endpackage

// Pins of bmj_lookup and the internal signals its testbench watches
interface bmj_lookup_tb_if
  import bmj_pkg::*;
(
    input logic clk
);

  logic rst_n;
  logic init_done;
  logic seg_valid;
  rx_seg_t seg;
  logic event_valid;
  rx_event_t event_out;
  logic cmd_valid;
  logic cmd_ready;
  lookup_cmd_t cmd;
  logic resp_valid;
  lookup_resp_t resp;

  // Internal
  logic s2_valid;
  logic [CUCKOO_WAYS-1:0][15:0] s2_index;
  logic s5_valid;
  logic s5_live;
  logic s5_stash_hit;
  logic s5_cam_hit;
  logic kick;
  logic cam_write;
  logic stash_valid;
  tuple_t stash_key;
  int sweep_index;
  int hash_count;
  int cam_count;

endinterface

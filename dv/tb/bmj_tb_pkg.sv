// Testbench classes for the Bemidji-TOE top level
package bmj_tb_pkg;
  `include "bmj_tb_util.svh"
  `include "bmj_tb_timer_watch.svh"
  `include "bmj_tb_seg.svh"
  `include "bmj_tb_conn.svh"
  `include "bmj_tb_mem.svh"
  `include "bmj_tb_lite.svh"
  `include "bmj_tb_mac.svh"
  `include "bmj_tb_link.svh"
  `include "bmj_tb_peer.svh"
  `include "bmj_tb_host.svh"
  `include "bmj_tb_env.svh"
  `include "bmj_tb_rand.svh"
  `include "bmj_tests.svh"
`ifdef BMJ_REF_MODEL
  `include "bmj_ref_model.svh"
`endif
endpackage

// Testbench classes
package tb_pkg;
  import hfg_build_pkg::*;
  import hfg_pkg::*;

  `include "tb_base.svh"
  `include "tb_frame.svh"
  `include "tb_time.svh"
  `include "tb_cfg.svh"
  `include "tb_apb.svh"
  `include "tb_rx_mac.svh"
  `include "tb_tx_mac.svh"
  `include "tb_model.svh"
  `include "tb_scoreboard.svh"
  `include "tb_counts.svh"
  `include "tb_regs.svh"
  `include "tb_library.svh"
  `include "tb_env.svh"
  `include "tb_tests.svh"
  `include "tb_selftests.svh"

  // Interfaces of the ports, set by the top before the environment is built
  virtual tb_rx_if rx_vifs[NUM_PORTS];
  virtual tb_tx_if tx_vifs[NUM_PORTS];
endpackage

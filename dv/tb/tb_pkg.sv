// =============================================================================
// tb_pkg.sv : top-level testbench classes
// =============================================================================

package tb_pkg;
  `include "tb_base.svh"
  `include "tb_link.svh"
  `include "tb_scoreboard.svh"
  `include "tb_host.svh"
  `include "tb_fabric.svh"
  `include "tb_apb.svh"
  `include "tb_env.svh"
  `include "tb_tests.svh"
endpackage

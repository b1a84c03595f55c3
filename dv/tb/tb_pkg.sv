// =============================================================================
// tb_pkg.sv : top-level testbench classes
// =============================================================================

package tb_pkg;
  `include "tb_base.svh"
  `include "tb_link.svh"
  `include "tb_scoreboard.svh"
  `include "tb_host.svh"
  `include "tb_fabric.svh"
`ifdef TB_MESH
  `include "tb_mesh.svh"
`endif
  `include "tb_apb.svh"
  `include "tb_env.svh"
  `include "tb_tests.svh"
  `include "tb_tests_features.svh"
  `include "tb_tests_perf.svh"
  `include "tb_tests_gaps.svh"
  `include "tb_tests_loss.svh"
  `include "tb_tests_credit.svh"
  `include "tb_tests_reboot.svh"
`ifdef TB_MESH
  `include "tb_tests_mesh.svh"
`endif
`ifdef TB_THREE
  `include "tb_tests_three.svh"
`endif
endpackage

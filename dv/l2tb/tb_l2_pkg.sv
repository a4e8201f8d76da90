// ============================================================================
// tb_l2_pkg.sv : classes of the grf_l2_top testbench
// ============================================================================

package tb_l2_pkg;

  `include "grf_params.vh"
  `include "grf_defs.vh"
  `include "grf_l2_params.vh"
  `include "grf_l2_defs.vh"

  `include "tb_rand.svh"
  `include "tb_l2_board.svh"
  `include "tb_l2_home.svh"
  `include "tb_l2_lsu.svh"
  `include "tb_l2_env.svh"
  `include "tb_l2_tests.svh"

endpackage

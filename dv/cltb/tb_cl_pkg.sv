// ============================================================================
// tb_cl_pkg.sv
// Classes of the cluster testbench
// ============================================================================

package tb_cl_pkg;

  import tb_grf_pkg::*;

  `include "grf_l2_params.vh"
  `include "grf_l2_defs.vh"

  `include "tb_cl_home.svh"
  `include "tb_cl_env.svh"
  `include "tb_cl_tests.svh"
  `include "tb_cl_tests_rules.svh"

endpackage

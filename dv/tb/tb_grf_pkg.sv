// ============================================================================
// tb_grf_pkg.sv
// Classes of the top-level testbench
// ============================================================================

package tb_grf_pkg;

  `include "grf_params.vh"
  `include "grf_defs.vh"

  typedef class tb_uop;
  typedef class tb_core;
  typedef class tb_home;
  typedef class tb_home_txn;
  typedef class tb_home_snoop;
  typedef class tb_home_wb;
  typedef class tb_axi;
  typedef class tb_trace;

  `include "tb_rand.svh"
  `include "tb_dtlb.svh"
  `include "tb_prog.svh"
  `include "tb_trace.svh"
  `include "tb_core.svh"
  `include "tb_home.svh"
  `include "tb_axi.svh"
  `include "tb_gen.svh"
  `include "tb_env.svh"
  `include "tb_tests_rrb.svh"
  `include "tb_tests_fig.svh"
  `include "tb_tests_flush.svh"
  `include "tb_tests_credit.svh"
  `include "tb_tests_release.svh"
  `include "tb_tests_fence.svh"
  `include "tb_tests_wb.svh"
  `include "tb_tests.svh"

endpackage

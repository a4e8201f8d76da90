// ============================================================================
// tb_cl_home.svh
// Home node of the cluster tests
// ============================================================================

// The home model of the top-level testbench, with the L2 as the agent. The
// L2's CompAck bound replaces the LSU's, its answer reservation is the one
// of the Griffin-L2 specification (section 5.4) over the marked snoops that
// the link checker sees, and a home snoop counts as parked once the L2 has
// sent it to the LSU marked. The specification gives no bound for the L2's
// answer to a home snoop, so only the watchdog holds it.
class tb_cl_home extends tb_home;

  function new(int ncores, longint unsigned seed, tb_trace trace);
    super.new(ncores, seed, trace);
    compack_bound = GRF_L2_COMPACK_BOUND;
    snoop_bound   = 0;
  endfunction

  virtual function int reserved_rsp(int core);
    return tb_cl_probe_pkg::reserved(core);
  endfunction

  virtual function longint parks_of(int core, int id);
    return tb_cl_probe_pkg::home_marks[core][id];
  endfunction

endclass

========================
Griffin-LSU Known Issues
========================

1 List
======

This is the one list of failing tests, missed targets and features not yet
built. Each line gives the reason.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - grf_top and the top-level testbench are not yet in the build
     - The units are being brought up one by one with their own tests; the
       top level follows once the load path, store buffer, MSHRs and agent
       have passed theirs.
   * - Litmus, random multi-core, reset and error tests at the top level
     - They need grf_top.
   * - Targets of the interface specification (data-way reads, store
       throughput, misses in flight, parked-answer bound, squash ratio, clock)
     - Not yet measured: the make targets that measure them run at the top
       level or after synthesis.
   * - Coverage, formal and mutant targets
     - Added to CI once every unit runs at the top level.
   * - make synth and make pnr
     - Not yet written.

// ============================================================================
// tb_cl_probe_pkg.sv : events and figures of each cluster
// ============================================================================

package tb_cl_probe_pkg;

  `include "grf_params.vh"
  `include "grf_defs.vh"
  `include "grf_l2_params.vh"
  `include "grf_l2_defs.vh"

  localparam int UNITS    = 8;
  localparam int HOME_IDS = 64;

  typedef bit [GRF_LINE_ADDR_W-1:0] cl_line_t;

  // Advanced by the testbench at every falling clock edge, so that every
  // checker sees one value at a rising edge
  longint cycle;
  int     errors;

  // --------------------------------------------------------------------------
  // Records
  // --------------------------------------------------------------------------

  // A snoop parked in the LSU. W is the cycle before the first cycle in which
  // the pointer of its entry is satisfied.
  typedef struct {
    int       id;
    cl_line_t line;
    longint   park_cycle;
    longint   write_cycle;
    longint   answer_cycle;
    longint   forward_cycle;
  } park_t;

  // A read of the LSU that the L2 served without a read to the home
  typedef struct {
    longint   req_cycle;
    longint   beat_cycle;
    longint   last_beat_cycle;
    int       txn;
    cl_line_t line;
  } hit_t;

  typedef struct {
    // Port events
    longint lsu_reads;
    longint l2_hits;
    longint home_reads;
    longint home_snoops;
    longint up_snoops;
    longint snp_to_lsu;
    longint marked;
    longint recalls;
    longint lsu_writebacks;
    longint wbacks_to_lsu;
    longint l2_writebacks;
    longint ent_requests;
    longint ent_grants;
    longint ent_refusals;
    longint ent_frees;
    longint forwards;
    longint marked_served;
    longint fill_errors_to_lsu;

    // Figures
    int     park_total_worst;
    int     park_share_worst;
    longint parked_answers;
    int     lsu_answer_worst;
    int     lsu_compack_worst;
    int     home_rsp_credits;
    int     mark_gap_last;  // cycles from an entry's grant to its marked snoop at the LSU

    // Open at the ports
    int     marked_open;
    int     open_requests;
    int     open_snoops;
    int     open_writebacks;
    int     open_forwards;
    int     open_fills;
  } view_t;

  view_t  view      [UNITS];
  park_t  parks     [UNITS] [$];
  hit_t   hits      [UNITS] [$];
  longint home_marks[UNITS] [HOME_IDS];
  int     requested_lines[UNITS] [cl_line_t];  // entry requests by line
  bit     lsu_pinned[UNITS] [cl_line_t];       // lines with an entry made and not released

  // Reads of the single-port RAM wrappers, by instance, and the paths of the
  // L2 data units, for the data-way reads per hit
  string  ram_paths [$];
  longint ram_reads [$];
  string  data_paths[UNITS] [$];
  longint data_reads[UNITS];

  // --------------------------------------------------------------------------
  // Functions
  // --------------------------------------------------------------------------

  function automatic void fail(int unit, string message);
    errors++;
    $error("cluster %0d cycle %0d: %s", unit, cycle, message);
  endfunction

  // RSP-out credits the L2 keeps for the answers of marked snoops
  function automatic int reserved(int unit);
    return (view[unit].marked_open < GRF_RRB_GROUP) ? view[unit].marked_open : GRF_RRB_GROUP;
  endfunction

  function automatic int register_ram(string path);
    ram_paths.push_back(path);
    ram_reads.push_back(0);
    return ram_paths.size() - 1;
  endfunction

  // Path of the instance that holds a bound module
  function automatic string parent_of(string path);
    for (int i = path.len() - 1; i > 0; i--) if (path[i] == ".") return path.substr(0, i - 1);
    return path;
  endfunction

  // Macro reads of the L2 data array of a cluster
  function automatic longint l2_macro_reads(int unit);
    longint total;
    total = 0;
    foreach (ram_paths[r]) begin
      foreach (data_paths[unit][d]) begin
        string prefix;
        prefix = {data_paths[unit][d], "."};
        if (ram_paths[r].len() > prefix.len() && ram_paths[r].substr(0, prefix.len() - 1) == prefix)
          total += ram_reads[r];
      end
    end
    return total;
  endfunction

  function automatic void clear_lsu(int unit);
    parks[unit].delete();
    lsu_pinned[unit].delete();
  endfunction

  function automatic void clear_l2(int unit);
    view[unit].marked_open     = 0;
    view[unit].open_requests   = 0;
    view[unit].open_snoops     = 0;
    view[unit].open_writebacks = 0;
    view[unit].open_forwards   = 0;
    view[unit].open_fills      = 0;
    for (int id = 0; id < HOME_IDS; id++) home_marks[unit][id] = 0;
  endfunction

  function automatic int park_count(int unit);
    return parks[unit].size();
  endfunction

  // The park of snoop ID that is still open, or -1
  function automatic int open_park(int unit, int id);
    foreach (parks[unit][k]) if (parks[unit][k].id == id && parks[unit][k].answer_cycle < 0) return k;
    return -1;
  endfunction

  // Every transaction at the ports of one cluster has ended
  function automatic void check_idle(int unit, string what);
    if (view[unit].open_requests != 0) fail(unit, $sformatf("%s: an entry request is unanswered", what));
    if (view[unit].open_snoops != 0)
      fail(unit, $sformatf("%s: %0d snoops to the LSU unanswered", what, view[unit].open_snoops));
    if (view[unit].open_writebacks != 0)
      fail(unit, $sformatf("%s: %0d WriteBacks of the LSU without WbAck", what, view[unit].open_writebacks));
    if (view[unit].open_forwards != 0)
      fail(unit, $sformatf("%s: %0d answers of marked snoops not sent to the home", what,
                           view[unit].open_forwards));
    if (view[unit].open_fills != 0)
      fail(unit, $sformatf("%s: %0d reads of the LSU without CompAck", what, view[unit].open_fills));
    foreach (parks[unit][k]) begin
      if (parks[unit][k].answer_cycle < 0)
        fail(unit, $sformatf("%s: parked snoop id %0d of line %h unanswered", what, parks[unit][k].id,
                             parks[unit][k].line));
    end
  endfunction

endpackage

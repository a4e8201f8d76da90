// ============================================================================
// tb_cl_env.svh
// Cluster environment: L2 registers, placement and end-of-test checks
// ============================================================================

localparam int TB_CL_COLORS = 16;  // physical page colours PA[15:12]

class tb_cl_env extends tb_tests;

  virtual tb_grf_if l2_vifs[];
  tb_apb            l2_apbs[];
  tb_cl_home        cl_home;
  int               l2_colors;

  function new(int ncores, longint unsigned seed);
    super.new(ncores, seed);
    l2_vifs = new[ncores];
  endfunction

  // The home of the top level is replaced by the cluster's before any
  // traffic, and each cluster gets a second APB master for its L2.
  function void build();
    super.build();
    cl_home = new(ncores, seed, trace);
    home    = cl_home;
    foreach (cores[c]) begin
      home.attach(c, vifs[c]);
      cores[c].home = home;
    end
    l2_apbs = new[ncores];
    foreach (l2_apbs[c]) begin
      l2_apbs[c] = new(ncores + c, l2_vifs[c]);
      l2_apbs[c].idle();
    end
    if ($value$plusargs("l2_colors=%d", l2_colors)) color_pages(l2_colors, 8000);
  endfunction

  function int l2_errors();
    int total;
    total = 0;
    foreach (l2_apbs[c]) total += l2_apbs[c].errors;
    return total;
  endfunction

  // --------------------------------------------------------------------------
  // Placement by L2 set
  // --------------------------------------------------------------------------

  // The next COUNT virtual pages go to physical pages of COLORS colours
  // only, so that random programs crowd that many L2 sets per L1 set.
  function void color_pages(int colors, int count);
    int first;
    first = rng.below(TB_CL_COLORS);
    for (longint unsigned vpage = dtlb.next_page; vpage < dtlb.next_page + count; vpage++) begin
      longint unsigned ppage;
      if (dtlb.page_of.exists(vpage)) continue;
      do begin
        ppage = ((64'h100 + (rng.next() >> 37)) & ~64'hF) | 64'((first + rng.below(colors)) % TB_CL_COLORS);
      end while (dtlb.taken.exists(ppage) || ppage < 64'h100);
      dtlb.page_of[vpage] = ppage;
      dtlb.taken[ppage]   = 1'b1;
    end
    $display("tb: pages of %0d colours from colour %0d", colors, first);
  endfunction

  // A fresh virtual page on a physical page of one colour, above or below
  // every random page, or at random
  function longint unsigned colored_page(int color, tb_place_e placement);
    longint unsigned va;
    longint unsigned ppage;
    va = dtlb.fresh_page();
    case (placement)
      TB_PLACE_HIGH: begin
        ppage = next_rrb_page;
        while (dtlb.taken.exists(ppage) || ppage % TB_CL_COLORS != color) ppage++;
        next_rrb_page = ppage + 1;
      end
      TB_PLACE_LOW: begin
        ppage = next_low_page;
        while (dtlb.taken.exists(ppage) || ppage % TB_CL_COLORS != color) ppage++;
        next_low_page = ppage + 1;
      end
      default: begin
        do begin
          ppage = ((64'h100 + (rng.next() >> 37)) & ~64'hF) | 64'(color);
        end while (dtlb.taken.exists(ppage) || ppage < 64'h100);
      end
    endcase
    dtlb.page_of[va/TB_PAGE_BYTES] = ppage;
    dtlb.taken[ppage]              = 1'b1;
    return va;
  endfunction

  // One dword location in L2 set SET (PA[15:6]): the colour is PA[15:12]
  // and the L1 set PA[11:6]
  function int l2_line(string name, int set, tb_place_e placement = TB_PLACE_RANDOM);
    longint unsigned page;
    page = colored_page(set / GRF_SETS, placement);
    return gen.add(rrb_prog, name, GRF_SIZE_D, page + 64 * (set % GRF_SETS));
  endfunction

  function int l2_set_of(int loc);
    bit [43:0] pa;
    pa = dtlb.translate(rrb_prog.locs[loc].va);
    return int'(pa[15:6]);
  endfunction

  // Places the locations of rrb_prog from index FIRST on, which were added
  // after the program was placed
  function void place_from(int first);
    tb_program part;
    part = new(rrb_prog.name, rrb_prog.ncores);
    for (int k = first; k < rrb_prog.locs.size(); k++) part.locs.push_back(rrb_prog.locs[k]);
    place(part);
  endfunction

  // Loads on core CORE of COUNT lines in the L1 set of LOC but in other L2
  // sets, which push LOC out of the L1 and leave it in the L2
  function void push_out_of_l1(int core, int loc, int count, string prefix);
    int set;
    int color;
    int first;
    set   = l2_set_of(loc);
    color = set / GRF_SETS;
    first = rrb_prog.locs.size();
    for (int k = 0; k < count; k++) begin
      int other;
      int evictor;
      other   = (color + 1 + k % (TB_CL_COLORS - 1)) % TB_CL_COLORS;
      evictor = l2_line($sformatf("%s_%0d", prefix, k), other * GRF_SETS + set % GRF_SETS);
      rrb_prog.code[core].push_back(gen.load(29, evictor, 1'b0));
    end
    place_from(first);
  endfunction

  // --------------------------------------------------------------------------
  // Events at the ports of each cluster
  // --------------------------------------------------------------------------

  function longint cl_event(int core, string what);
    case (what)
      "parks":        return tb_cl_probe_pkg::park_count(core);
      "marked":       return tb_cl_probe_pkg::view[core].marked;
      "recalls":      return tb_cl_probe_pkg::view[core].recalls;
      "grants":       return tb_cl_probe_pkg::view[core].ent_grants;
      "refusals":     return tb_cl_probe_pkg::view[core].ent_refusals;
      "requests":     return tb_cl_probe_pkg::view[core].ent_requests;
      "frees":        return tb_cl_probe_pkg::view[core].ent_frees;
      "l2_hits":      return tb_cl_probe_pkg::view[core].l2_hits;
      "home_reads":   return tb_cl_probe_pkg::view[core].home_reads;
      "forwards":     return tb_cl_probe_pkg::view[core].forwards;
      "lsu_reads":    return tb_cl_probe_pkg::view[core].lsu_reads;
      "writebacks":   return tb_cl_probe_pkg::view[core].lsu_writebacks;
      default: begin
        fail($sformatf("no cluster event %s", what));
        return 0;
      end
    endcase
  endfunction

  task wait_cl(int core, string what, longint goal, string why, output bit ok);
    longint start;
    start = cycle;
    ok    = 1'b1;
    while (cl_event(core, what) < goal) begin
      @(posedge vifs[0].clk);
      if (cycle - start > TB_RRB_WAIT) begin
        fail($sformatf("%s: cluster %0d %s at %0d after %0d cycles, expected %0d", why, core, what,
                       cl_event(core, what), TB_RRB_WAIT, goal));
        ok = 1'b0;
        return;
      end
    end
  endtask

  // The park record of unit CORE with index K, or the last one
  function tb_cl_probe_pkg::park_t park_record(int core, int k = -1);
    if (k < 0) k = tb_cl_probe_pkg::parks[core].size() - 1;
    return tb_cl_probe_pkg::parks[core][k];
  endfunction

  // --------------------------------------------------------------------------
  // L2 registers
  // --------------------------------------------------------------------------

  task read_l2_counter(int core, int index, output longint unsigned value);
    l2_apbs[core].read_counter(index, value);
  endtask

  task check_l2_reset_registers();
    bit [11:0] addr [] = '{
        GRF_L2_REG_ID,
        GRF_L2_REG_ENABLE,
        GRF_L2_REG_POWER,
        GRF_L2_REG_ERR_STAT,
        GRF_L2_REG_ERR_ADDR_L,
        GRF_L2_REG_ERR_ADDR_H,
        GRF_L2_REG_IRQ_EN,
        GRF_L2_REG_CNT_CTRL
    };
    bit [31:0] reset[] = '{GRF_L2_ID_VALUE, 32'h3, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'h1};
    bit [31:0] mask [] = '{32'hFFFF_FFFF, 32'h3, 32'h1, 32'h3, 32'hFFFF_FFC0, 32'hFFF, 32'h3, 32'h1};
    bit [11:0] unmapped[] = '{12'h024, 12'h0FC, 12'h100 + 12'(8 * GRF_L2_EV_COUNT), 12'h400, 12'hFFC};
    foreach (l2_apbs[c]) begin
      bit [31:0] value;
      foreach (addr[i]) begin
        l2_apbs[c].read(addr[i], value);
        if ((value & mask[i]) != reset[i])
          fail($sformatf("cluster %0d L2 register %h reads %h after reset, expected %h", c, addr[i], value,
                         reset[i]));
      end
      for (int n = 0; n < GRF_L2_EV_COUNT; n++) begin
        longint unsigned count;
        if (n == GRF_L2_EV_CYCLES) continue;
        read_l2_counter(c, n, count);
        if (count != 0) fail($sformatf("cluster %0d L2 counter %0d reads %0d after reset", c, n, count));
      end
      foreach (unmapped[i]) begin
        l2_apbs[c].read(unmapped[i], value, 1'b1);
        if (value != 0) fail($sformatf("cluster %0d L2 unmapped register %h reads %h", c, unmapped[i], value));
      end
      if (l2_vifs[c].lsu_irq !== 1'b0) fail($sformatf("cluster %0d l2_irq high after reset", c));
    end
  endtask

  // Every L2 event counter against the events seen at the ports since BASE,
  // which was taken when the counters were cleared
  task check_l2_counters(int core, tb_cl_probe_pkg::view_t base);
    tb_cl_probe_pkg::view_t now_view;
    longint unsigned        expected [GRF_L2_EV_COUNT];
    string                  names  [GRF_L2_EV_COUNT] = '{
        "HITS",
        "MISSES",
        "SNOOPS",
        "SNP_FILTER",
        "SNP_TO_LSU",
        "PARKED",
        "RECALLS",
        "WB_IN",
        "WB_OUT",
        "ENT_GRANT",
        "ENT_REFUSE",
        "CYCLES"
    };
    now_view                         = tb_cl_probe_pkg::view[core];
    expected[GRF_L2_EV_HITS]           = now_view.l2_hits - base.l2_hits;
    expected[GRF_L2_EV_MISSES]         = now_view.home_reads - base.home_reads;
    expected[GRF_L2_EV_SNOOPS]         = now_view.home_snoops - base.home_snoops;
    expected[GRF_L2_EV_SNP_TO_LSU]     = now_view.snp_to_lsu - base.snp_to_lsu;
    expected[GRF_L2_EV_SNP_FILTER]     = expected[GRF_L2_EV_SNOOPS] - expected[GRF_L2_EV_SNP_TO_LSU];
    expected[GRF_L2_EV_PARKED]         = now_view.marked - base.marked;
    expected[GRF_L2_EV_RECALLS]        = now_view.recalls - base.recalls;
    expected[GRF_L2_EV_WB_IN]          = now_view.wbacks_to_lsu - base.wbacks_to_lsu;
    expected[GRF_L2_EV_WB_OUT]         = now_view.l2_writebacks - base.l2_writebacks;
    expected[GRF_L2_EV_ENT_GRANT]      = now_view.ent_grants - base.ent_grants;
    expected[GRF_L2_EV_ENT_REFUSE]     = now_view.ent_refusals - base.ent_refusals;
    for (int n = 0; n < GRF_L2_EV_COUNT; n++) begin
      longint unsigned value;
      read_l2_counter(core, n, value);
      $display("tb: cluster %0d L2 %s=%0d", core, names[n], value);
      if (n == GRF_L2_EV_CYCLES) begin
        if (value == 0) fail($sformatf("cluster %0d L2 CYCLES reads 0", core));
      end else if (value != expected[n]) begin
        fail($sformatf("cluster %0d L2 counter %s reads %0d, %0d events at the ports", core, names[n],
                       value, expected[n]));
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // End of test
  // --------------------------------------------------------------------------

  // The bound at the L2's home port, from the ports and the LSU's writes, in
  // every test. PARK_WORST of the LSU measures the LSU's share alone.
  virtual task check_park_bound();
    int     total_worst;
    int     share_worst;
    longint answers;
    super.check_park_bound();
    total_worst = 0;
    share_worst = 0;
    answers     = 0;
    foreach (cores[c]) begin
      if (park_worst_seen[c] > GRF_L2_LSU_PARK_SHARE) begin
        fail($sformatf("unit %0d PARK_WORST %0d, the LSU's share is %0d", c, park_worst_seen[c],
                       GRF_L2_LSU_PARK_SHARE));
      end
      if (tb_cl_probe_pkg::view[c].park_total_worst > total_worst)
        total_worst = tb_cl_probe_pkg::view[c].park_total_worst;
      if (tb_cl_probe_pkg::view[c].park_share_worst > share_worst)
        share_worst = tb_cl_probe_pkg::view[c].park_share_worst;
      answers += tb_cl_probe_pkg::view[c].parked_answers;
      if (home.idle()) tb_cl_probe_pkg::check_idle(c, test);
    end
    $display("tb: %0d parked answers at the L2's home ports", answers);
    print_figure("park_answer_at_l2_rsp", real'(total_worst));
    print_figure("park_answer_lsu_share", real'(share_worst));
    if (answers > 0) begin
      target("park_answer_at_l2_rsp", real'(total_worst), real'(GRF_PARK_ANSWER_BOUND), 1'b1);
      target("park_answer_lsu_share", real'(share_worst), real'(GRF_L2_LSU_PARK_SHARE), 1'b1);
    end
    if (tb_cl_probe_pkg::errors > 0)
      fail($sformatf("%0d failures of the cluster checkers", tb_cl_probe_pkg::errors));
    if (l2_errors() > 0) fail($sformatf("%0d failures of the L2 APB masters", l2_errors()));
  endtask

  virtual function void report();
    super.report();
    foreach (cores[c]) begin
      tb_cl_probe_pkg::view_t view;
      view = tb_cl_probe_pkg::view[c];
      $display("tb: cluster %0d LSU reads %0d, L2 hits %0d, home reads %0d, home snoops %0d, snoops to the LSU %0d (marked %0d, recalls %0d)",
               c, view.lsu_reads, view.l2_hits, view.home_reads, view.home_snoops, view.up_snoops,
               view.marked, view.recalls);
      $display("tb: cluster %0d entry requests %0d, granted %0d, refused %0d, freed %0d; marked answers %0d, parked answers %0d, served at once %0d",
               c, view.ent_requests, view.ent_grants, view.ent_refusals, view.ent_frees, view.forwards,
               view.parked_answers, view.marked_served);
      $display("tb: cluster %0d parked answer worst %0d cycles at l2_rsp, %0d at lsu_rsp; LSU answer worst %0d and CompAck worst %0d cycles with credits",
               c, view.park_total_worst, view.park_share_worst, view.lsu_answer_worst,
               view.lsu_compack_worst);
    end
  endfunction

endclass

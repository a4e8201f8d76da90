# ============================================================================
# grf_top.sdc
# Timing constraints of the load-store unit
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------

# Times in ps and loads in fF, the units of the ASAP7 cell libraries
set clk_period      2500
set clk_uncertainty 50

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty $clk_uncertainty [get_clocks clk]

# The neighbours of every port sit on the same core clock, behind a tree like
# this block's own. Port delays are therefore given against a virtual copy of
# clk, which the layout has follow the latency of the built tree. Against the
# ideal clk, an input would arrive a whole tree latency before its register
# is clocked and miss hold by that much.
create_clock -name clk_ports -period $clk_period
set_clock_uncertainty $clk_uncertainty [get_clocks clk_ports]

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------

# Delay outside the block as a fraction of the period, by interface, against
# clk_ports. An input arrives its max fraction into the cycle, and an output
# must be stable its max fraction before the next edge. The table matches the port-budget table
# of the interface specification.
#
#   group          dir  max   min   ports
set port_budgets {
  {core_in         in   0.50  0.02  {core_*}}
  {core_out        out  0.50  0.02  {lsu_core_ready lsu_lq_* lsu_sq_* lsu_ssn_next
                                     lsu_ld_* lsu_st_* lsu_squash_*}}
  {chan_in         in   0.50  0.02  {home_*}}
  {chan_out        out  0.50  0.02  {lsu_req_* lsu_rsp_* lsu_dat_* lsu_snp_credit
                                     lsu_rspin_credit lsu_datin_credit}}
  {axi_in          in   0.50  0.02  {m_axi_awready m_axi_wready m_axi_bid m_axi_bresp
                                     m_axi_bvalid m_axi_arready m_axi_rid m_axi_rdata
                                     m_axi_rresp m_axi_rlast m_axi_rvalid}}
  {axi_out         out  0.50  0.02  {m_axi_awid m_axi_awaddr m_axi_awlen m_axi_awsize
                                     m_axi_awburst m_axi_awlock m_axi_awcache
                                     m_axi_awprot m_axi_awqos m_axi_awvalid
                                     m_axi_wdata m_axi_wstrb m_axi_wlast m_axi_wvalid
                                     m_axi_bready m_axi_arid m_axi_araddr m_axi_arlen
                                     m_axi_arsize m_axi_arburst m_axi_arlock
                                     m_axi_arcache m_axi_arprot m_axi_arqos
                                     m_axi_arvalid m_axi_rready}}
  {apb_in          in   0.50  0.02  {apb_psel apb_penable apb_pwrite apb_paddr
                                     apb_pwdata}}
  {apb_out         out  0.50  0.02  {apb_prdata apb_pready apb_pslverr lsu_irq}}
}

foreach budget $port_budgets {
  lassign $budget group direction max_fraction min_fraction patterns
  set max_delay [expr {$max_fraction * $clk_period}]
  set min_delay [expr {$min_fraction * $clk_period}]
  set ports [get_ports $patterns]
  if {$direction eq "in"} {
    set_input_delay -max $max_delay -clock clk_ports $ports
    set_input_delay -min $min_delay -clock clk_ports $ports
  } else {
    set_output_delay -max $max_delay -clock clk_ports $ports
    set_output_delay -min $min_delay -clock clk_ports $ports
  }
}

# ----------------------------------------------------------------------------
# Port loads
# ----------------------------------------------------------------------------

set port_load 4

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load $port_load [all_outputs]

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------

# rst_n is asynchronous and reaches only the reset synchronizer, whose release
# to the rest of the block is timed as usual.
set_false_path -from [get_ports rst_n]

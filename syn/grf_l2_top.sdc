# ============================================================================
# grf_l2_top.sdc
# Timing constraints of the private L2
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------

# Times in ps and loads in fF, the units of the ASAP7 cell libraries
set clk_period      2500
set clk_uncertainty 50

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty $clk_uncertainty [get_clocks clk]

# The LSU and the home sit on the same core clock, behind a tree like this
# block's own, so port delays are given against a virtual copy of clk that
# the layout has follow the latency of the built tree.
create_clock -name clk_ports -period $clk_period
set_clock_uncertainty $clk_uncertainty [get_clocks clk_ports]

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------

# Delay outside the block as a fraction of the period, by interface, against
# clk_ports. Every port of the L2 has the budget of the channel ports of the
# load-store unit. The forward of a released answer runs from lsu_rsp_* to the
# l2_rsp_* registers and is timed whole against the input budget.
#
#   group          dir  max   min   ports
set port_budgets {
  {home_in         in   0.50  0.02  {home_*}}
  {home_out        out  0.50  0.02  {l2_req_* l2_rsp_* l2_dat_* l2_snp_credit
                                     l2_rspin_credit l2_datin_credit}}
  {lsu_in          in   0.50  0.02  {lsu_req_* lsu_rsp_* lsu_dat_* lsu_snp_credit
                                     lsu_rspin_credit lsu_datin_credit}}
  {lsu_out         out  0.50  0.02  {up_*}}
  {sideband_in     in   0.50  0.02  {lsu_ent_*}}
  {sideband_out    out  0.50  0.02  {l2_ent_rsp_* l2_resv_ok}}
  {apb_in          in   0.50  0.02  {apb_psel apb_penable apb_pwrite apb_paddr
                                     apb_pwdata}}
  {apb_out         out  0.50  0.02  {apb_prdata apb_pready apb_pslverr l2_irq}}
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

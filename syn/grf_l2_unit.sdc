# ============================================================================
# grf_l2_unit.sdc
# Timing constraints of one L2 unit synthesized alone
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------

# Times in ps and loads in fF, the units of the ASAP7 cell libraries
set clk_period      2500
set clk_uncertainty 50

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty $clk_uncertainty [get_clocks clk]

create_clock -name clk_ports -period $clk_period
set_clock_uncertainty $clk_uncertainty [get_clocks clk_ports]

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------

# A unit's inputs come from the other units of grf_l2_top, whose floorplan is
# not made yet. Each side of a unit-to-unit wire is given a third of the
# period: an input arrives 0.33 T into the cycle and an output must be stable
# 0.33 T before the next edge. The APB port keeps the budget of the interface
# specification.
set unit_fraction 0.33
set apb_fraction  0.50
set min_fraction  0.02

set inputs  [all_inputs -no_clocks]
set outputs [all_outputs]

set_input_delay  -max [expr {$unit_fraction * $clk_period}] -clock clk_ports $inputs
set_input_delay  -min [expr {$min_fraction * $clk_period}] -clock clk_ports $inputs
set_output_delay -max [expr {$unit_fraction * $clk_period}] -clock clk_ports $outputs
set_output_delay -min [expr {$min_fraction * $clk_period}] -clock clk_ports $outputs

set apb_ports [concat [get_ports -quiet apb_*] [get_ports -quiet l2_irq]]
if {[llength $apb_ports] > 0} {
  set_input_delay  -max [expr {$apb_fraction * $clk_period}] -clock clk_ports [get_ports -quiet {apb_psel apb_penable apb_pwrite apb_paddr apb_pwdata}]
  set_output_delay -max [expr {$apb_fraction * $clk_period}] -clock clk_ports [get_ports -quiet {apb_prdata apb_pready apb_pslverr l2_irq}]
}

# ----------------------------------------------------------------------------
# Port loads
# ----------------------------------------------------------------------------

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 $outputs

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------

# A unit takes rst_n already synchronized by the top, so its release is
# timed as usual.

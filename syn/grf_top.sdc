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

# ----------------------------------------------------------------------------
# Ports
# ----------------------------------------------------------------------------

set io_max_delay [expr {0.4 * $clk_period}]
set io_min_delay 20
set port_load    4

set data_inputs [all_inputs -no_clocks]
set reset_port  [get_ports -quiet rst_n]

set_input_delay  -max $io_max_delay -clock clk $data_inputs
set_input_delay  -min $io_min_delay -clock clk $data_inputs
set_output_delay -max $io_max_delay -clock clk [all_outputs]
set_output_delay -min $io_min_delay -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load $port_load [all_outputs]

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------

# rst_n is asynchronous. At the top it reaches only the reset synchronizer,
# whose release to the rest of the block is timed as usual. A unit that is
# synthesized alone takes that release on its own rst_n, so its recovery
# checks are timed only at the top.
if {[llength $reset_port] > 0} {
  set_false_path -from $reset_port
}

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

# Every port takes the channel budget of the interface specification. For a
# signal between two units this is the share of a path that starts at a
# register in one unit and ends at a register in the other.
set max_fraction 0.50
set min_fraction 0.02

set inputs [all_inputs -no_clocks]
set inputs [lsearch -all -inline -not -exact $inputs [get_ports rst_n]]

set_input_delay -max [expr {$max_fraction * $clk_period}] -clock clk_ports $inputs
set_input_delay -min [expr {$min_fraction * $clk_period}] -clock clk_ports $inputs
set_output_delay -max [expr {$max_fraction * $clk_period}] -clock clk_ports [all_outputs]
set_output_delay -min [expr {$min_fraction * $clk_period}] -clock clk_ports [all_outputs]

# Signals that pass through two units in one cycle are split between them.
# The LSU's answer at lsu_rsp_* leaves grf_l2_up as l2u_fwd_* by 0.55 T on
# its way to the home's RSP-out flops in grf_l2_coh. An answer line index
# leaves a register of grf_l2_coh, and its data is back by 0.40 T.
proc split_path {names arrival} {
  global clk_period
  set ports [get_ports -quiet $names]
  if {[llength $ports] == 0} {
    return
  }
  foreach port $ports {
    if {[get_property $port direction] eq "input"} {
      set_input_delay -max [expr {$arrival * $clk_period}] -clock clk_ports $port
    } else {
      set_output_delay -max [expr {(1.0 - $arrival) * $clk_period}] -clock clk_ports $port
    }
  }
}

split_path {l2u_fwd_*} 0.55
split_path {l2u_ansbuf_data} 0.40
split_path {l2c_ansbuf_idx} 0.10

# ----------------------------------------------------------------------------
# Port loads
# ----------------------------------------------------------------------------

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 [all_outputs]

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------

set_false_path -from [get_ports rst_n]

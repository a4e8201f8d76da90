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

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------

# A unit talks to its neighbours inside grf_l2_top, most of them from a flop
# to a flop, so the default budget is small. The t2 match of the mirror is
# combinational into the decision of the pipe, and its pin mask leaves a
# register through one correction. The pipe's t2 outputs end in the
# neighbours' registers and macros after a little logic. The sideband ports
# keep the budget of the interface specification. Each pair of rows across
# the two units adds up to less than the period.
#
#   group          dir  max   ports
set port_budgets {
  {default_in      in   0.10  {*}}
  {default_out     out  0.10  {*}}
  {ready_out       out  0.30  {l2p_*_ready}}
  {t2_out          out  0.20  {l2p_t2_*}}
  {match_out       out  0.55  {l2k_t2_match l2k_t2_match_idx l2k_t2_match_store}}
  {pins_full_out   out  0.65  {l2k_t2_pins_full}}
  {pin_mask_out    out  0.75  {l2k_t2_pin_mask}}
  {match_in        in   0.45  {l2k_t2_match l2k_t2_match_idx l2k_t2_match_store}}
  {pins_full_in    in   0.30  {l2k_t2_pins_full}}
  {pin_mask_in     in   0.20  {l2k_t2_pin_mask}}
  {hit_way_in      in   0.50  {l2p_t2_grant_way}}
  {decision_in     in   0.75  {l2p_t2_grant l2p_t2_refuse_cause l2p_t2_park_valid
                                 l2p_t2_parkdone_valid}}
  {sideband_in     in   0.50  {lsu_ent_*}}
  {sideband_out    out  0.50  {l2_ent_rsp_*}}
}

# Later rows override earlier ones on the same port
set input_names {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ne "rst_n"} {
    lappend input_names [get_full_name $port]
  }
}

foreach budget $port_budgets {
  lassign $budget group direction max_fraction patterns
  set max_delay [expr {$max_fraction * $clk_period}]
  set ports {}
  foreach port [get_ports -quiet $patterns] {
    set name [get_full_name $port]
    if {($direction eq "in") == ($name in $input_names) && $name ni {clk rst_n}} {
      lappend ports $port
    }
  }
  if {[llength $ports] == 0} {
    continue
  }
  if {$direction eq "in"} {
    set_input_delay -max $max_delay -clock clk $ports
    set_input_delay -min 0 -clock clk $ports
  } else {
    set_output_delay -max $max_delay -clock clk $ports
    set_output_delay -min 0 -clock clk $ports
  }
}

# ----------------------------------------------------------------------------
# Port loads
# ----------------------------------------------------------------------------

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------

set_false_path -from [get_ports rst_n]

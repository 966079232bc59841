# CLOCK
# Times are in ps. The multipliers' gated clocks of rpk_mont_pair come from
# the same root as clk, so they are sources of the same clock.
set clk_period 2500
set clock_ports [get_ports -quiet {clk mont_clk*}]
create_clock -name clk -period $clk_period $clock_ports

# Jitter margin, kept after the clock tree is built.
set_clock_uncertainty -setup 50 [get_clocks clk]

# BOUNDARY
# Every unit port faces a register of a neighbouring unit or of the SoC.
# The far side is given 30 percent of the period for setup. Its register
# sits at the end of a clock tree like this unit's own, which a propagated
# clock here does not show, so the least time it launches data after the
# edge, and the least time it still needs data after the edge, is that
# tree's insertion delay at the fast corner with its clock-to-output or
# hold time: 6 percent of the period.
set max_fraction 0.30
set min_fraction 0.06
set inputs [all_inputs -no_clocks]

# The gated clocks of rpk_pwr leave as clocks. They take no output delay,
# because the level above builds its clock tree from them and balances
# their insertion delay.
set outputs {}
foreach port [all_outputs] {
  if {[string match gclk* [get_name $port]]} {
    create_generated_clock -name [get_name $port] -source [get_ports clk] -divide_by 1 $port
  } else {
    lappend outputs $port
  }
}

# rst_n is timed like any other input, because layout builds its buffer
# tree.
set_input_delay -clock clk -max [expr {$max_fraction * $clk_period}] $inputs
set_input_delay -clock clk -min [expr {$min_fraction * $clk_period}] $inputs
set_output_delay -clock clk -max [expr {$max_fraction * $clk_period}] $outputs
set_output_delay -clock clk -min [expr {-$min_fraction * $clk_period}] $outputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 $outputs

# EXCEPTIONS
# qreqn is asynchronous and is only read through rpk_sync.
set qreqn [get_ports -quiet qreqn]
if {[llength $qreqn] > 0} {
  set_false_path -from $qreqn
}

# test_en is held low in functional mode and only moves with the clock stopped.
set test_en [get_ports -quiet test_en]
if {[llength $test_en] > 0} {
  set_case_analysis 0 $test_en
}

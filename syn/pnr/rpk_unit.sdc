# CLOCK
# Times are in ps. The multipliers' gated clocks of rpk_mont_pair come from
# the same root as clk, so they are sources of the same clock.
set clk_period 2500
set clock_ports [get_ports -quiet {clk mont_clk*}]
create_clock -name clk -period $clk_period $clock_ports

# Jitter margin, kept after the clock tree is built.
set_clock_uncertainty -setup 50 [get_clocks clk]

# BOUNDARY
# Every unit port faces a register of a neighbouring unit or of the SoC,
# which sits on the same balanced clock tree as this unit's own registers.
# Port delays are therefore given from the clock pin of one of this unit's
# flops (-reference_pin), so that after clock tree synthesis the far side
# launches and captures at this unit's own insertion delay, at each corner.
# The far side takes 30 percent of the period for setup. It launches no
# earlier than the reference edge (its clock-to-output covers the skew
# between the two sinks) and needs data held 2 percent of the period after
# it (its hold time plus that skew).
set max_fraction 0.30
set hold_fraction 0.02
set inputs [all_inputs -no_clocks]

# The reference is the first flop clock pin of clk in name order. Macros,
# laid-out blocks and clock gates are left out, because their clock pins
# are balanced against other targets than the flops.
set reference_pins {}
foreach pin [all_registers -clock_pins -clock clk] {
  if {[string match DFFH* [get_property [get_cells -of_objects $pin] ref_name]]} {
    lappend reference_pins [get_full_name $pin]
  }
}
set reference_pin [get_pins [lindex [lsort $reference_pins] 0]]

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
set boundary [list -clock clk -reference_pin $reference_pin]
set_input_delay {*}$boundary -max [expr {$max_fraction * $clk_period}] $inputs
set_input_delay {*}$boundary -min 0 $inputs
set_output_delay {*}$boundary -max [expr {$max_fraction * $clk_period}] $outputs
set_output_delay {*}$boundary -min [expr {-$hold_fraction * $clk_period}] $outputs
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

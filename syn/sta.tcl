set out $::env(RPK_OUT)
set top [expr {[info exists ::env(RPK_TOP)] ? $::env(RPK_TOP) : "rpk_top"}]

# Standard cells go first so that the design is read in their units (ps).
foreach lib [concat $::env(RPK_CELL_LIBS) $::env(RPK_MACRO_LIBS)] {
  read_liberty $lib
}
read_verilog $out/netlist.v
link_design $top
read_sdc $::env(RPK_SDC)

check_setup -verbose > $out/sta_check.rpt
report_checks -path_delay max -format slack_only > $out/sta_groups.rpt
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -sort_by_slack \
  -fields {fanout} -digits 1 > $out/sta_paths.rpt
report_tns -max > $out/sta_tns.rpt

# MONTGOMERY STAGES
# The FIOS carry recurrence is the loop through k_q, one 67-bit add per
# cycle. A top without rpk_mont writes neither report.
set mont_regs {}
set carry_regs {}
foreach cell [all_registers -cells] {
  set name [get_full_name $cell]
  if {[string match {*u_mont.*} $name]} {
    lappend mont_regs $cell
    if {[string match {*u_mont.k_q*} $name]} {
      lappend carry_regs $cell
    }
  }
}
if {[llength $carry_regs] > 0} {
  report_checks -path_delay max -from $mont_regs -to $mont_regs -digits 1 > $out/sta_mont.rpt
  report_checks -path_delay max -from $carry_regs -to $mont_regs -digits 1 \
    > $out/sta_mont_carry.rpt
}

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

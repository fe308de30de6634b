define_corners wc bc
foreach lib $::env(STA_WC_LIBS) {
  read_liberty -corner wc $lib
}
foreach lib $::env(STA_BC_LIBS) {
  read_liberty -corner bc $lib
}
foreach lef $::env(STA_LEFS) {
  read_lef $lef
}
foreach netlist $::env(STA_NETLISTS) {
  read_verilog $netlist
}
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)

set out_dir $::env(STA_OUT)
source [file join [file dirname [info script]] hold_repair.tcl]
repair_hold $out_dir $::env(STA_NETLISTS) $::env(STA_DONT_USE)

# SLACK BY CORNER
# The netlist as repaired for hold.
report_checks -path_delay max -corner wc -format slack_only -digits 1 > $out_dir/sta_setup_wc.rpt
report_checks -path_delay min -corner wc -format slack_only -digits 1 > $out_dir/sta_hold_wc.rpt
report_checks -path_delay min -corner bc -format slack_only -digits 1 > $out_dir/sta_hold_bc.rpt

# WORST PATHS
report_checks -path_delay max -corner wc -fields {fanout} -digits 1 > $out_dir/sta_setup_wc_path.rpt
report_checks -path_delay min -corner wc -digits 1 > $out_dir/sta_hold_wc_path.rpt
report_checks -path_delay min -corner bc -digits 1 > $out_dir/sta_hold_bc_path.rpt
report_checks -path_delay min -corner bc -group_path_count 20 -format end -digits 1 > $out_dir/sta_hold_bc_ends.rpt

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
read_verilog $::env(STA_NETLISTS)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)

set out_dir $::env(STA_OUT)
source [file join [file dirname [info script]] hold_repair.tcl]
repair_hold $out_dir $::env(STA_NETLISTS) $::env(STA_DONT_USE)

# SLACK BY CORNER, AFTER THE HOLD REPAIR
report_checks -path_delay max -corner wc -format slack_only -digits 1 > $out_dir/sta_setup_wc.rpt
report_checks -path_delay min -corner wc -format slack_only -digits 1 > $out_dir/sta_hold_wc.rpt
report_checks -path_delay min -corner bc -format slack_only -digits 1 > $out_dir/sta_hold_bc.rpt
report_checks -path_delay min -corner bc -digits 1 > $out_dir/sta_hold_bc_path.rpt

# MODELS
# One cell per corner, named after the box, so that the top can be timed
# with every unit in place.
foreach corner {wc bc} {
  write_timing_model -corner $corner -library_name $::env(STA_MODEL_CELL)_$corner \
    -cell_name $::env(STA_MODEL_CELL) $out_dir/$::env(STA_MODEL_CELL)_$corner.lib
}

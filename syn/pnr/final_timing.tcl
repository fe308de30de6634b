source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

extract_parasitics -ext_model_file $::env(RCX_RULES)

set reports $::env(REPORTS_DIR)
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -format slack_only -digits 1 > $reports/final_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -format slack_only -digits 1 > $reports/final_hold_$corner.rpt
  report_checks -path_delay max -corner $corner -digits 1 > $reports/final_setup_${corner}_path.rpt
  report_checks -path_delay min -corner $corner -digits 1 > $reports/final_hold_${corner}_path.rpt
}

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set reports $::env(REPORTS_DIR)
extract_parasitics -ext_model_file $::env(RCX_RULES)
write_spef $::env(RESULTS_DIR)/6_final_timing.spef
read_spef $::env(RESULTS_DIR)/6_final_timing.spef

set channel [open $reports/final_checks.rpt w]

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  foreach {kind delay} {setup max hold min} {
    puts $channel [format "%s %s %.1f" $kind $corner [worst_slack -$delay -corner $corner]]
    report_checks -path_delay $delay -corner $corner -digits 1 -group_path_count 5 \
      > $reports/final_${kind}_${corner}_path.rpt
  }
  report_checks -path_delay min -corner $corner -from [all_inputs] -digits 1 \
    > $reports/final_hold_${corner}_inputs.rpt
  report_checks -path_delay min -corner $corner -to [all_outputs] -digits 1 \
    > $reports/final_hold_${corner}_outputs.rpt
}

# ROUTING
# A signal net with two or more pins and no wire is unrouted.
set routed 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $channel "routed_nets $routed"
puts $channel "unrouted_nets $unrouted"
close $channel

# HOLD REPAIR OF A SYNTHESIZED NETLIST
# Synthesis times setup only. A register file or RAM macro asks 50 ps of hold
# on its write pins at every corner, more than a register's fastest
# clock-to-output and one gate give at the fast corner, so a register that
# feeds a macro pin through a gate or less misses hold under ideal clocks.
# The timer pads each path that misses, at either corner, with delay cells,
# and the netlist is written again with them. Slack before the repair is kept
# in the *_synth reports, and the repair writes its table to the log.
# Needs the technology and cell LEFs read before the netlist is linked.
proc repair_hold {out_dir netlist dont_use} {
  report_checks -path_delay min -corner wc -format slack_only -digits 1 > $out_dir/sta_hold_wc_synth.rpt
  report_checks -path_delay min -corner bc -format slack_only -digits 1 > $out_dir/sta_hold_bc_synth.rpt
  report_checks -path_delay min -corner bc -digits 1 > $out_dir/sta_hold_bc_synth_path.rpt
  set_dont_use $dont_use
  repair_timing -hold -verbose
  write_verilog $netlist
}

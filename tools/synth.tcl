proc setting {name {default ""}} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

# FILE LISTS
# Checkers and bind files are left out, they hold no design logic.
proc expand_list {path} {
  set sources {}
  set channel [open $path r]
  set text [read $channel]
  close $channel
  foreach line [split $text "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    if {[string match "-f *" $line]} {
      lappend sources {*}[expand_list [string trim [string range $line 3 end]]]
    } elseif {[string match "*_chk.sv" $line] || [string match "*_bind*.sv" $line]} {
      continue
    } else {
      lappend sources $line
    }
  }
  return $sources
}

set unit [setting SYN_UNIT]
set top [setting SYN_TOP]
set out_dir [setting SYN_OUT]
file mkdir $out_dir

# The simulation models of the RAM macros are left out, so that the library
# cells of the same names are used.
set macro_cells {}
foreach lib [setting SYN_MACRO_LIBS] {
  lappend macro_cells [file rootname [file tail $lib]]
}

set sources {}
foreach list [setting SYN_FILES] {
  foreach source [expand_list $list] {
    if {[lsearch -exact $macro_cells [file rootname [file tail $source]]] >= 0} {
      continue
    }
    if {[lsearch -exact $sources $source] < 0} {
      lappend sources $source
    }
  }
}

# LIBRARIES
# Macros come after the cells, since the first library sets the time unit.
foreach lib [concat [setting SYN_LIBS] [setting SYN_MACRO_LIBS]] {
  read_liberty $lib
}
read_lef {*}[setting SYN_LEFS]
set_dont_use [setting SYN_DONT_USE]
if {[setting SYN_WIRE_RC] ne ""} {
  flow_source [setting SYN_WIRE_RC]
}
set_thread_count [setting SYN_THREADS 4]

# Each kept module is built once for all its places, which holds down the
# memory of a large build.
if {[setting SYN_KEEP] ne ""} {
  set_keep_hierarchy -ports {*}[setting SYN_KEEP]
}

# SOURCES
set read_options [list -top $top -ignore_assertions -boxes_by_parameters]
foreach pair [setting SYN_PARAMS] {
  lappend read_options -parameter $pair
}
foreach macro [setting SYN_MACROS] {
  lappend read_options -blackbox $macro
}
read_rtl {*}$read_options {*}$sources

# Registers keep their polarity so the netlist can be proved against the RTL.
set_design_rules -same_polarity
if {[setting SYN_RESET] ne ""} {
  set_reset_inputs [setting SYN_RESET]
}

read_sdc [setting SYN_SDC]

# BUILD
set synth_options [list -effort [setting SYN_EFFORT medium]]
if {[setting SYN_STAGES] ne ""} {
  lappend synth_options -stages [setting SYN_STAGES]
}
synthesize {*}$synth_options

# REPORTS
write_netlist $out_dir/$top.v
report_results > $out_dir/results.rpt
report_cell_usage > $out_dir/cells.rpt
report_design_area > $out_dir/area.rpt
report_checks -path_count 20 -digits 1 -as_given > $out_dir/setup.rpt
report_checks -path_count 200 -format end -digits 1 -as_given > $out_dir/setup_ends.rpt
report_worst_slack -max -digits 1 -as_given > $out_dir/wns.rpt
report_memories > $out_dir/memories.rpt
report_estimate > $out_dir/estimate.rpt
report_check_types -digits 1 > $out_dir/design_rules.rpt

set registers [llength [all_registers -cells]]
set channel [open $out_dir/registers.txt w]
puts $channel $registers
close $channel

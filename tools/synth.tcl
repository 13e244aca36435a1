# gatesyn script for one unit or build: gatesyn tools/synth.tcl VARS LIST UNIT SIZE OUT_DIR
#
# VARS holds the stock flow's view of syn/config.mk, one "NAME: value" a line,
# as its print- targets write it. LIST is the build's file list and the unit's
# parameters come from its line of syn/units.list. The slow-corner libraries
# come first, so the standard cells set the time unit (ps) and the macros'
# Liberty is read last.

lassign $argv vars_file list_file unit size out_dir

set channel [open $vars_file r]
foreach line [split [read $channel] "\n"] {
  if {[regexp {^([A-Z_]+): ?(.*)$} $line -> name value]} {
    set flow($name) [string trim $value]
  }
}
close $channel

foreach name {SDC_FILE WC_LIB_FILES DONT_USE_CELLS TECH_LEF SC_LEF ADDITIONAL_LEFS
              PLATFORM_DIR TIEHI_CELL_AND_PORT TIELO_CELL_AND_PORT} {
  if {![info exists flow($name)] || $flow($name) eq ""} {
    error "flow variable $name is missing from $vars_file"
  }
}

# Parameters of the unit at this size
set units_file [file join [file dirname $flow(SDC_FILE)] units.list]
set channel [open $units_file r]
set parameters {}
set listed 0
foreach line [split [read $channel] "\n"] {
  if {[regexp {^\s*(#|$)} $line]} {
    continue
  }
  set words [regexp -all -inline {\S+} $line]
  if {[lindex $words 0] eq $unit && [lindex $words 1] eq $size} {
    set parameters [lrange $words 2 end]
    set listed 1
  }
}
close $channel
if {!$listed} {
  error "$unit is not listed for the $size build in $units_file"
}

set_thread_count 2

# Libraries and layout views
read_liberty -dont_use $flow(DONT_USE_CELLS) {*}$flow(WC_LIB_FILES)
read_lef -tech $flow(TECH_LEF)
read_lef -library $flow(SC_LEF) {*}$flow(ADDITIONAL_LEFS)
flow_source $flow(PLATFORM_DIR)/setRC.tcl

# Sources
# The build's file list is read as gatesyn reads -f lists on its command line
proc list_words {file} {
  set channel [open $file r]
  set words {}
  foreach line [split [read $channel] "\n"] {
    regsub {//.*$} $line {} line
    lappend words {*}[regexp -all -inline {\S+} $line]
  }
  close $channel
  set files {}
  set includes {}
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      incr index
      lassign [list_words [lindex $words $index]] nested_files nested_includes
      lappend files {*}$nested_files
      lappend includes {*}$nested_includes
    } elseif {[regexp {^\+incdir\+(.*)$} $word -> dir]} {
      lappend includes {*}[split [string trimright $dir +] +]
    } else {
      lappend files $word
    }
  }
  return [list $files $includes]
}

lassign [list_words $list_file] sources includes
set rtl_options [list -top $unit -ignore_assertions]
foreach dir $includes {
  lappend rtl_options -include $dir
}
foreach parameter $parameters {
  lappend rtl_options -parameter $parameter
}
read_rtl {*}$rtl_options {*}$sources

# Registers keep their polarity so that the netlist can be proved against the RTL
set_design_rules -same_polarity

# Buffer trees on wide data nets are built here rather than left to layout,
# so that report_checks times the netlist much as layout will see it. The aim
# of 90% of the period keeps a margin, because gatesyn gives all slack of its
# estimate to area and report_checks then missed by up to 300 ps on the tops.
set_layout_estimate -figures {pin_trees 4 aim 0.9}
set_tie_cells -high $flow(TIEHI_CELL_AND_PORT) -low $flow(TIELO_CELL_AND_PORT)
read_sdc $flow(SDC_FILE)

synthesize -stages $out_dir/stages

# Results
report_results > $out_dir/results.txt
report_worst_slack -max -digits 1 > $out_dir/worst_slack.txt
report_checks -path_count 50 -digits 1 > $out_dir/timing.txt
report_checks -path_count 100000 -slack_max 0 -format end -digits 1 > $out_dir/endpoints.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
write_netlist $out_dir/netlist.v

# Data paths alone
# The reset inputs reach every register through a tree that layout builds, so
# before placement their paths are shown apart. This cut changes the reports
# below only, not the netlist.
set reset_ports [get_ports -quiet {*rst_n*}]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
report_worst_slack -max -digits 1 > $out_dir/data_worst_slack.txt
report_checks -path_count 50 -digits 1 > $out_dir/data_timing.txt
report_checks -path_count 100000 -slack_max 0 -format end -digits 1 > $out_dir/data_endpoints.txt

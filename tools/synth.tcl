# gatesyn script for one unit or build: gatesyn tools/synth.tcl VARS OUT_DIR
#
# VARS holds the stock flow's view of syn/config.mk, one "NAME: value" a line,
# as its print- targets write it. The slow-corner libraries come first, so the
# standard cells set the time unit (ps) and the macros' Liberty is read last.

lassign $argv vars_file out_dir

set channel [open $vars_file r]
foreach line [split [read $channel] "\n"] {
  if {[regexp {^([A-Z_]+): ?(.*)$} $line -> name value]} {
    set flow($name) [string trim $value]
  }
}
close $channel

foreach name {DESIGN_NAME VERILOG_FILES VERILOG_INCLUDE_DIRS SDC_FILE WC_LIB_FILES
              DONT_USE_CELLS TECH_LEF SC_LEF ADDITIONAL_LEFS PLATFORM_DIR
              TIEHI_CELL_AND_PORT TIELO_CELL_AND_PORT} {
  if {![info exists flow($name)] || $flow($name) eq ""} {
    error "flow variable $name is missing from $vars_file"
  }
}
if {![info exists flow(VERILOG_TOP_PARAMS)]} {
  set flow(VERILOG_TOP_PARAMS) ""
}

set_thread_count 2

# Libraries and layout views
read_liberty -dont_use $flow(DONT_USE_CELLS) {*}$flow(WC_LIB_FILES)
read_lef -tech $flow(TECH_LEF)
read_lef -library $flow(SC_LEF) {*}$flow(ADDITIONAL_LEFS)
flow_source $flow(PLATFORM_DIR)/setRC.tcl

# Sources
set rtl_options [list -top $flow(DESIGN_NAME) -ignore_assertions]
foreach dir $flow(VERILOG_INCLUDE_DIRS) {
  lappend rtl_options -include $dir
}
foreach {name value} $flow(VERILOG_TOP_PARAMS) {
  lappend rtl_options -parameter $name=$value
}
read_rtl {*}$rtl_options {*}$flow(VERILOG_FILES)

# Registers keep their polarity so that the netlist can be proved against the RTL
set_design_rules -same_polarity

# Buffer trees on wide data nets are built here rather than left to layout,
# so that report_checks times the netlist much as layout will see it. The aim
# of 90% of the period keeps a margin, because gatesyn gives all slack of its
# estimate to area and report_checks then missed by up to 300 ps on the tops.
set_layout_estimate -figures {pin_trees 4 aim 0.9}
set_tie_cells -high $flow(TIEHI_CELL_AND_PORT) -low $flow(TIELO_CELL_AND_PORT)
read_sdc $flow(SDC_FILE)

synthesize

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

# Sign-off figures of a routed unit, run at the end of the flow's final report
# on the extracted parasitics. Writes REPORTS_DIR/signoff.rpt, which
# tools/pnr_check.py reads.

set signoff_file [file join $::env(REPORTS_DIR) signoff.rpt]
set signoff [open $signoff_file w]

proc report_text {command} {
  sta::redirect_string_begin
  uplevel 1 $command
  return [sta::redirect_string_end]
}

# Worst slack at each corner, as the paths of each group print it
puts $signoff "section slack"
foreach corner $::env(TIMING_CORNERS) {
  foreach {check min_max} {setup max hold min} {
    puts $signoff "corner $corner $check"
    puts $signoff [report_text [list report_checks -path_delay $min_max -corner $corner \
      -format slack_only -digits 1]]
  }
}

# Crossing bounds
# The first flop of each synchronizer of a pointer, flush request or time
# mark, with the worst path into it from another clock domain. The write side
# of each port's FIFO runs on the sample clock and the read side on the core
# clock. Paths are picked by the clocks they come from rather than by their
# start, because synthesis may merge a pointer's register with another (the
# top gray bit is the top binary bit).
puts $signoff "section crossings"
set core_side {}
set sample_side {}
foreach flop [all_registers -cells] {
  set name [get_full_name $flop]
  if {[regexp {(u_wr_ptr_sync|u_rd_link[./]u_sync)[./]stage_r\\?\[0\\?\]} $name]} {
    lappend core_side $flop
  } elseif {[regexp {(u_rd_ptr_sync|u_wr_link[./]u_sync|u_mark_sync)[./]stage_r\\?\[0\\?\]} $name]} {
    lappend sample_side $flop
  }
}
puts $signoff "flops [expr {[llength $core_side] + [llength $sample_side]}]"

# Each corner has a mode of its own with its own clocks, so the bounds are
# reported corner by corner.
foreach corner $::env(TIMING_CORNERS) {
  set_scene $corner
  set sample_clocks [get_clocks -quiet {smp_clk_* time_mark_clk}]
  set core_clocks [get_clocks -quiet {core_clk core_port_clk time_mark_clk}]
  foreach {flops from_clocks} [list $core_side $sample_clocks $sample_side $core_clocks] {
    if {[llength $flops] > 0} {
      puts $signoff [report_text [list report_checks -path_delay max -corner $corner \
        -from $from_clocks -to $flops -format end -group_path_count 100000 \
        -endpoint_path_count 1 -digits 1]]
    }
  }
}
set_scene [lindex $::env(TIMING_CORNERS) 0]

# Routing
# A net with two or more pins and no wire is left unrouted.
puts $signoff "section routing"
set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 20} {
      puts $signoff "unrouted [$net getName]"
    }
  }
}
puts $signoff "nets $nets"
puts $signoff "unrouted nets $unrouted"
puts $signoff "section end"
close $signoff

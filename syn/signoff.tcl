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
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    puts $signoff "corner $corner $check"
    puts $signoff [report_text [list report_checks -path_delay $min_max -corner $corner \
      -format slack_only -digits 1]]
  }
}

# Crossing bounds
# The same registers as in the constraints: the gray pointers and flush
# requests of each async FIFO and the time-mark input, into the first flop of
# their synchronizers.
puts $signoff "section crossings"
set sources [get_ports -quiet i_time_mark]
set flops {}
foreach flop [all_registers -cells] {
  set name [get_full_name $flop]
  if {[regexp {u_fifo[./](wr|rd)_gray_r|u_(wr|rd)_link[./](request|ack)_r} $name]} {
    lappend sources $flop
  }
  if {[regexp {(u_(wr|rd)_ptr_sync|u_(wr|rd)_link[./]u_sync|u_mark_sync)[./]stage_r\\?\[0\\?\]} $name]} {
    lappend flops $flop
  }
}
puts $signoff "flops [llength $flops]"
if {[llength $flops] > 0} {
  puts $signoff [report_text [list report_checks -path_delay max -from $sources -to $flops \
    -format end -group_path_count 100000 -endpoint_path_count 1 -digits 1]]
}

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

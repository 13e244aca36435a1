# Flow hook: each corner of TIMING_CORNERS is timed in a mode of its own, and
# the virtual clocks of the port delays follow that corner's clock tree.
#
# A clock latency belongs to a mode, and the stock flow's CORNERS puts every
# corner in one, so align_virtual_clocks had to give the virtual clock one
# latency over both trees (LPN-0102): the soonest arrival at BC as early, an
# arrival at WC as late. Output ports were then held at BC to a capture as late
# as the WC tree. The flow is therefore run without CORNERS and reads the
# libraries of CORNER alone, and this hook adds the other corners.
#
# laypnr does not take PNR_ALIGN_VIRTUAL_CLOCKS from the environment of a step
# run by the stock flow, so each step that times sets it again.

set timing_corners $::env(TIMING_CORNERS)
set first_corner [lindex $timing_corners 0]
if {[llength [get_modes]] != 1 || [llength [get_scenes]] != 1} {
  error "pnr_align: expected one mode and one scene from the flow, found\
    [llength [get_modes]] and [llength [get_scenes]]; is CORNERS set?"
}

# Constraints of the step, as the flow read them
set step_sdc [file join $::env(RESULTS_DIR) timing_modes.sdc]
write_sdc $step_sdc

# Libraries of every corner, each file read once
set read_files $::env(LIB_FILES)
foreach corner $timing_corners {
  foreach file $::env(${corner}_LIB_FILES) {
    if {[lsearch -exact $read_files $file] < 0} {
      read_liberty $file
      lappend read_files $file
    }
  }
}

# One mode and one scene per corner
# The first set_mode renames the flow's mode and drops its constraints.
set_mode $first_corner
read_sdc $step_sdc
define_scene $first_corner -mode $first_corner -liberty $::env(${first_corner}_LIB_FILES)
foreach corner [lrange $timing_corners 1 end] {
  read_sdc -mode $corner $step_sdc
  define_scene $corner -mode $corner -liberty $::env(${corner}_LIB_FILES)
}
set_mode $first_corner
file delete $step_sdc

# The rest of the step reports by corner (report_power wants one per scene)
set ::env(CORNERS) $timing_corners

align_virtual_clocks -follow

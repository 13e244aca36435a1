# Timing constraints of the baseband and of its units (times in ps, the unit of the ASAP7 libraries)

# Clocks
set core_period 2500.0
set sample_period [expr {1.0e6 / 32.736}]

# Setup margin for jitter of the clock sources
set setup_uncertainty 50.0

# Port delays as shares of the period of their clock
# The minimum input delay is the sender's shortest clock-to-output time, and the
# minimum output delay is minus the receiver's hold time.
set input_max_share 0.20
set input_min_share 0.02
set output_max_share 0.20
set output_min_share -0.02

# Port electrical environment
set driving_cell BUFx2_ASAP7_75t_R
set driving_pin Y
set output_load 2.0

proc port_names {ports} {
  set names {}
  foreach port $ports {
    lappend names [get_full_name $port]
  }
  return $names
}

proc port_bit {name index} {
  return [get_ports -quiet [format {%s[%d]} $name $index]]
}

# Core clock
create_clock -name core_clk -period $core_period [get_ports i_clk]
set_clock_uncertainty -setup $setup_uncertainty [get_clocks core_clk]

# Core ports are timed against a virtual clock of the same period, which layout
# gives the latency of the core clock tree. The logic on the far side of a port
# sits behind the same tree, so its launch and capture move with ours. Against
# the ideal core clock, every input of a unit missed hold by the tree's latency.
# Each corner is timed in a mode of its own, so that the latency is that of the
# corner's own tree. With one latency over both corners, the outputs were held
# at BC to a capture as late as the WC tree.
create_clock -name core_port_clk -period $core_period
set_clock_uncertainty -setup $setup_uncertainty [get_clocks core_port_clk]

# Sample clocks, one per port
# Buses are looked up by name, because OpenROAD stops on a pattern such as
# i_smp_clk[*] where a unit has no such port.
set sample_clock_ports [get_ports -quiet i_smp_clk]
set num_sample_ports [llength $sample_clock_ports]
set sample_inputs {}

if {$num_sample_ports > 0} {
  set raw_width [expr {[llength [get_ports -quiet i_smp_i]] / $num_sample_ports}]
}

for {set port 0} {$port < $num_sample_ports} {incr port} {
  set clock_name smp_clk_$port
  set data [port_bit i_smp_rst_n $port]
  for {set bit 0} {$bit < $raw_width} {incr bit} {
    set index [expr {$port * $raw_width + $bit}]
    set data [concat $data [port_bit i_smp_i $index] [port_bit i_smp_q $index]]
  }
  create_clock -name $clock_name -period $sample_period [port_bit i_smp_clk $port]
  set_clock_uncertainty -setup $setup_uncertainty [get_clocks $clock_name]
  set_input_delay -max [expr {$input_max_share * $sample_period}] -clock $clock_name $data
  set_input_delay -min [expr {$input_min_share * $sample_period}] -clock $clock_name $data
  set sample_inputs [concat $sample_inputs [port_names $data]]
}

# Time-mark input
# The mark comes from outside the receiver on no clock of ours, and each sample
# port takes it through a two-flop grd_sync. Its port delays are given on a
# virtual clock at the core period, so that they read as those of the core
# ports, and the path from the pin to the synchronizer is bounded below.
set time_mark [get_ports -quiet i_time_mark]
if {[llength $time_mark] > 0} {
  create_clock -name time_mark_clk -period $core_period
  set_input_delay -max [expr {$input_max_share * $core_period}] -clock time_mark_clk $time_mark
  set_input_delay -min [expr {$input_min_share * $core_period}] -clock time_mark_clk $time_mark
}

# Clock domain crossings
# Every crossing between the core and a sample port goes through the async FIFO,
# whose gray-coded pointers and flush requests pass through grd_sync and whose
# data are read only after the pointer that covers them has arrived. The clocks
# have no fixed phase, so no hold check between them means anything.
#
# Asynchronous clock groups would leave these wires untimed, and layout could
# then skew the bits of one gray pointer apart by more than a sample period, so
# that the far side sees a code that was never sent. The groups also outrank a
# path delay, so instead every path from one domain to another is held to one
# core period with the clock latency left out. This keeps the bits of each
# pointer within a period of the faster clock, and the FIFO's data within the
# time that the pointer takes through its three flops.
set crossing_bound $core_period
set domains [list [get_clocks {core_clk core_port_clk}]]
foreach clock [get_clocks -quiet smp_clk_*] {
  lappend domains [list $clock]
}
set sources $domains
if {[llength [get_clocks -quiet time_mark_clk]] > 0} {
  lappend sources [get_clocks time_mark_clk]
}
foreach from_domain $sources {
  foreach to_domain $domains {
    if {$from_domain ne $to_domain} {
      set_max_delay -ignore_clock_latency -from $from_domain -to $to_domain $crossing_bound
      set_false_path -hold -from $from_domain -to $to_domain
    }
  }
}

# A port's reset is a level that the core takes through a two-flop grd_sync.
# It arrives at the sender's delay on the sample clock, which the bound above
# would count against a core period, so its bound adds that delay.
foreach port [get_ports -quiet i_smp_rst_n*] {
  set_max_delay -ignore_clock_latency -from $port -to [get_clocks {core_clk core_port_clk}] \
    [expr {$input_max_share * $sample_period + $crossing_bound}]
}

# Core-clock ports: AXI, reset, PPS and the interfaces of the units
set skipped [concat [list i_clk] $sample_inputs [port_names $sample_clock_ports] [port_names $time_mark]]
set core_inputs {}
foreach port [all_inputs] {
  if {[lsearch -exact $skipped [get_full_name $port]] < 0} {
    lappend core_inputs $port
  }
}
if {[llength $core_inputs] > 0} {
  set_input_delay -max [expr {$input_max_share * $core_period}] -clock core_port_clk $core_inputs
  set_input_delay -min [expr {$input_min_share * $core_period}] -clock core_port_clk $core_inputs
}
set_output_delay -max [expr {$output_max_share * $core_period}] -clock core_port_clk [all_outputs]
set_output_delay -min [expr {$output_min_share * $core_period}] -clock core_port_clk [all_outputs]

set_driving_cell -lib_cell $driving_cell -pin $driving_pin [all_inputs -no_clocks]
set_load $output_load [all_outputs]

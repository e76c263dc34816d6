# Worst port delays of one synthesized unit with no external delay, per port

set top $env(PORT_TOP)
set period 3125

# Slow and fast corner
define_corners slow fast
foreach lib $env(PORT_SLOW_LIBS) {
  read_liberty -corner slow $lib
}
foreach lib $env(PORT_FAST_LIBS) {
  read_liberty -corner fast $lib
}
read_verilog $env(PORT_NETLIST)
link_design $top

# Ideal clock at the port, no margin, ports at the edge
create_clock -name clk -period $period [get_ports clk]
set inputs [all_inputs -no_clocks]
set_input_delay 0 -clock clk $inputs
set_output_delay 0 -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 1.0 [all_outputs]
foreach port [get_ports -quiet {rst_n}] {
  set_false_path -from $port
}

# A port that no cell pin reads or drives reports a slack of 0
proc connected {port} {
  return [llength [get_pins -quiet -of_objects [get_nets -quiet [get_full_name $port]]]]
}

proc bus {port} {
  regsub {\[\d+\]$} [get_full_name $port] {} name
  return $name
}

# Keep the worst figure of each bus
proc keep {table key value better} {
  upvar $table figures
  if {![info exists figures($key)] || [expr "$value $better $figures($key)"]} {
    set figures($key) $value
  }
}

# Ports through to ports, worst path per pair of buses
set input_buses [dict create]
foreach port $inputs {
  dict lappend input_buses [bus $port] $port
}
dict for {from ports} $input_buses {
  foreach path_end [find_timing_paths -from $ports -to [all_outputs] -path_delay max \
                      -group_path_count 100000 -endpoint_path_count 1 -unique_paths_to_endpoint] {
    set delay [expr {$period - [get_property $path_end slack]}]
    keep through "$from [bus [get_property $path_end endpoint]]" $delay >
  }
}

# Flop to port and port to flop, with the paths between ports cut. The
# setup slack gives the latest arrival (outputs) or the latest use (inputs),
# the hold slack the earliest arrival at an output, and at an input how much
# earlier than the edge a change may come before a flop's hold fails.
set_false_path -from $inputs -to [all_outputs]
foreach port $inputs {
  set name [bus $port]
  if {![connected $port]} {
    continue
  }
  set slack [get_property $port slack_max]
  if {$slack < 1e29} {
    keep late in,$name [expr {$period - $slack}] >
  }
  set slack [get_property $port slack_min]
  if {$slack < 1e29} {
    keep early in,$name [expr {-$slack}] >
  }
  incr bits(in,$name)
}
foreach port [all_outputs] {
  set name [bus $port]
  if {![connected $port]} {
    continue
  }
  set slack [get_property $port slack_max]
  if {$slack < 1e29} {
    keep late out,$name [expr {$period - $slack}] >
  }
  set slack [get_property $port slack_min]
  if {$slack < 1e29} {
    keep early out,$name $slack <
  }
  incr bits(out,$name)
}

# Report, in ps
puts "# $top: ports with no external delay, ideal clock, slow corner late and fast corner early"
puts [format "%-4s %-34s %5s %8s %8s" dir port bits late early]
foreach key [lsort [array names bits]] {
  lassign [split $key ,] dir name
  set figures {}
  foreach table {late early} {
    lappend figures [expr {[info exists ${table}($key)] ? [format %.0f [set ${table}($key)]] : "-"}]
  }
  puts [format "%-4s %-34s %5d %8s %8s" $dir $name $bits($key) {*}$figures]
}
puts "# through the unit, port to port"
foreach key [lsort [array names through]] {
  lassign $key from to
  puts [format "thru %-34s %-34s %8.0f" $from $to $through($key)]
}

set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)

# DESIGN
# ASAP7 timing groups on output pins
suppress_msg 1212
foreach lib $::env(SYNTH_CELL_LIBS) {
  read_liberty $lib
}
foreach lib $::env(SYNTH_MACRO_LIBS) {
  read_liberty $lib
}
read_verilog $out/netlist.v
link_design $top
read_sdc syn/constraints.sdc

# Reset is left out of this run. Before placement rst_n drives every control
# flop through one unbuffered net, and the layout flow times it once buffered.
set_false_path -from [get_ports -quiet rst_n]

proc unit_of {instance} {
  set slash [string first / $instance]
  if {$slash < 0} {
    return "(top)"
  }
  return [string range $instance 0 [expr {$slash - 1}]]
}

proc unit_of_pin {pin} {
  set name [get_full_name $pin]
  return [unit_of [string range $name 0 [expr {[string last / $name] - 1}]]]
}

# CELLS PER UNIT
puts "== CELLS"
set cells [dict create]
set flops [dict create]
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  set unit [unit_of [get_full_name $cell]]
  dict incr cells $unit
  dict incr flops $unit 0
}
foreach pin [all_registers -clock_pins] {
  dict incr flops [unit_of_pin $pin]
}
dict for {unit count} $cells {
  puts "cells $unit $count [dict get $flops $unit]"
}

# MACROS
puts "== MACROS"
set macros [dict create]
foreach cell [get_cells -hierarchical *] {
  set ref [get_property $cell ref_name]
  if {[string match fake* $ref]} {
    dict incr macros $ref
  }
}
dict for {ref count} $macros {
  puts "macro $ref $count"
}

# PROCESSING ELEMENTS
puts "== PE"
set pe_cells [dict create]
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical] &&
      [string match *ozp_mont_pe* [get_property $cell ref_name]]} {
    dict set pe_cells [get_full_name $cell] 0
  }
}
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  set name [get_full_name $cell]
  foreach pe [dict keys $pe_cells] {
    if {[string first "$pe/" $name] == 0} {
      dict incr pe_cells $pe
      break
    }
  }
}
dict for {pe count} $pe_cells {
  puts "pe $pe $count"
}

# SLACK PER UNIT
puts "== UNITS"
set endpoints [dict create]
foreach pin [sta::endpoints] {
  dict lappend endpoints [unit_of_pin $pin] $pin
}
# A path found by find_timing_paths is freed by the next search, so its
# properties are read before the failing endpoints are counted.
dict for {unit pins} $endpoints {
  set path [find_timing_paths -path_delay max -to $pins]
  if {$path eq ""} {
    puts "unit $unit [llength $pins] unconstrained"
    continue
  }
  set worst [format "%.1f %s %s" [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]]]
  set failing [find_timing_paths -path_delay max -to $pins -slack_max 0 \
    -group_path_count 1000000 -endpoint_path_count 1]
  puts "unit $unit [llength $pins] [llength $failing] $worst"

  set path [find_timing_paths -path_delay max -from [all_registers] -to $pins]
  if {$path ne ""} {
    puts [format "internal %s %.1f %s %s" $unit [get_property $path slack] \
      [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]]]
  }
}

# WORST PATHS
puts "== PATHS"
foreach path [find_timing_paths -path_delay max -group_path_count 5000 -endpoint_path_count 1] {
  puts [format "path %.1f %s %s" [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]]]
}

# DETAIL
puts "== DETAIL"
report_checks -path_delay max -group_path_count 3 -fields {fanout cap slew} -digits 1
report_worst_slack -max
report_tns
puts "== END"

set design $::env(GFBC_PLACED_ODB)
set libraries $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set path_count 20
if {[info exists ::env(GFBC_PATH_COUNT)]} {
  set path_count $::env(GFBC_PATH_COUNT)
}

# placed design at the slow corner
read_db $design
read_liberty $libraries/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
set macros {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master getType] == "BLOCK"} {
    lappend macros [$master getName]
  }
}
foreach macro [lsort -unique $macros] {
  read_liberty $libraries/sg13g2_sram/lib/${macro}_slow_1p08V_125C.lib
}
read_sdc [file join [file dirname [info script]] constraints.sdc]

# wires from the placement, with the platform's layer resistance and capacitance
source $::env(FLOW_HOME)/platforms/ihp-sg13g2/setRC.tcl
estimate_parasitics -placement

report_design_area
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 3
report_tns -digits 3
report_wns -digits 3
report_worst_slack -max -digits 3
puts "failing setup endpoints: [sta::endpoint_violation_count max]"
puts "max slew violations: [sta::max_slew_violation_count]"
puts "max capacitance violations: [sta::max_capacitance_violation_count]"

# logic depth of the worst paths
# The worst path to an endpoint is read back from the JSON form of
# report_checks. Its cells after the start are counted and their delays
# summed, each with the wire into it, with buffers and inverters apart,
# because after repair_design they mostly stand for load rather than logic.
proc path_summary {endpoint} {
  sta::redirect_string_begin
  report_checks -path_delay max -to $endpoint -format json
  set text [sta::redirect_string_end]
  regexp {"source_path": \[(.*?)\n  \]} $text -> source
  set points [regexp -all -inline {\{[^\{\}]*\}} $source]

  regexp {"pin": "([^"]*)"} [lindex $points 0] -> start
  regexp {"arrival": ([^,\s]+)} [lindex $points 0] -> previous
  set cells 0
  set buffers 0
  set logic_delay 0.0
  set buffer_delay 0.0
  foreach point [lrange $points 1 end] {
    # drivers carry their load capacitance, ports have no instance
    if {![string match {*"capacitance"*} $point] || [string match {*"instance": ""*} $point]} {
      continue
    }
    regexp {"cell": "([^"]*)"} $point -> cell
    regexp {"arrival": ([^,\s]+)} $point -> arrival
    set delay [expr {($arrival - $previous) * 1e9}]
    set previous $arrival
    set lib_cell [lindex [get_lib_cells */$cell] 0]
    if {[get_property $lib_cell is_buffer] || [get_property $lib_cell is_inverter]} {
      incr buffers
      set buffer_delay [expr {$buffer_delay + $delay}]
    } else {
      incr cells
      set logic_delay [expr {$logic_delay + $delay}]
    }
  }
  return [list $start $cells $buffers [format "%.2f" $logic_delay] [format "%.2f" $buffer_delay]]
}

# report_checks frees the path ends of find_timing_paths, so slack and
# endpoint are taken from every path end before any path is summarized
puts "slack end start logic_cells buffers logic_delay buffer_delay"
set ends {}
foreach path_end [find_timing_paths -path_delay max -group_path_count $path_count \
    -endpoint_path_count 1 -sort_by_slack] {
  lappend ends [list [expr {[$path_end slack] * 1e9}] [$path_end pin]]
}
foreach end $ends {
  lassign $end slack pin
  puts [format "%.3f %s %s" $slack [get_full_name $pin] [join [path_summary $pin]]]
}

# failing endpoints by register
# Bit indices and the mapped cell suffix are dropped from the endpoint name,
# so one line stands for every bit of one register, macro or output port.
set worst [dict create]
set count [dict create]
foreach path_end [find_timing_paths -path_delay max -group_path_count 1000000 \
    -endpoint_path_count 1 -slack_max 0 -sort_by_slack] {
  set pin [$path_end pin]
  if {[$pin instance] == [sta::top_instance]} {
    set name [get_full_name $pin]
  } else {
    set name [get_full_name [$pin instance]]
  }
  regsub {\$_.*$} $name {} name
  regsub {\[[0-9]+\]$} $name {} name
  dict incr count $name
  if {![dict exists $worst $name]} {
    dict set worst $name [list [expr {[$path_end slack] * 1e9}] $pin]
  }
}
puts "register failing_endpoints worst_slack end start logic_cells buffers logic_delay buffer_delay"
dict for {name end} $worst {
  lassign $end slack pin
  puts [format "%s %d %.3f %s %s" $name [dict get $count $name] $slack \
    [get_full_name $pin] [join [path_summary $pin]]]
}

# removal and hold
# Clocks are ideal before clock tree synthesis, so the worst minimum-delay
# slack stands for the removal checks behind the reset stages.
report_worst_slack -min -digits 3
puts "failing hold and removal endpoints: [sta::endpoint_violation_count min]"

# reset assertion to the port flops
# The clear arcs of the flops are off by default in OpenSTA. They are turned
# on last, so that the reports above keep the usual arcs, to time rst_ni
# falling through the directly cleared port flops to their outputs against
# the port budgets. The valid and write bits lead mem_req_o and pready leads
# apb_rsp_o in the packed structs.
proc port_bits {bus count} {
  set indices {}
  foreach port [get_ports ${bus}*] {
    if {[regexp {\[([0-9]+)\]$} [get_full_name $port] -> index]} {
      lappend indices $index
    }
  }
  if {[llength $indices] == 0} {
    error "no bits of $bus"
  }
  set top [tcl::mathfunc::max {*}$indices]
  set bits {}
  for {set bit 0} {$bit < $count} {incr bit} {
    lappend bits [get_ports "${bus}\[[expr {$top - $bit}]\]"]
  }
  return $bits
}

set sta_preset_clear_arcs_enabled 1
set reset_outputs [concat [port_bits mem_req_o 2] [port_bits apb_rsp_o 1] \
  [get_ports {out_de_o out_hsync_o out_vsync_o irq_o}]]
foreach output $reset_outputs {
  foreach delay {max min} {
    set paths [find_timing_paths -path_delay $delay -from [get_ports rst_ni] -to $output]
    if {[llength $paths] == 0} {
      error "no timed path from rst_ni to [get_full_name $output]"
    }
    puts [format "reset assertion to %s, %s delay slack: %.3f" [get_full_name $output] \
      $delay [expr {[[lindex $paths 0] slack] * 1e9}]]
  }
}
report_checks -path_delay max -from [get_ports rst_ni] -to $reset_outputs \
  -fields {fanout cap slew} -digits 3

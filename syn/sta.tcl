set netlist $::env(GFBC_NETLIST)
set libraries $::env(PDK_ROOT)/ihp-sg13g2/libs.ref

# slow corner, with the macros the netlist uses
read_liberty $libraries/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
set file [open $netlist]
set macros [lsort -unique [regexp -all -inline {RM_IHPSG13_\w+} [read $file]]]
close $file
foreach macro $macros {
  read_liberty $libraries/sg13g2_sram/lib/${macro}_slow_1p08V_125C.lib
}

read_verilog $netlist
set top gfbc_top
if {[info exists ::env(GFBC_TOP)]} {
  set top $::env(GFBC_TOP)
}
link_design $top
read_sdc [file join [file dirname [info script]] constraints.sdc]

# wire model before placement
# The library's wire load tables grow without limit past a fanout of 20, and
# the synthesized netlist is not buffered yet, so the default is the Zero
# table and a larger one is chosen with GFBC_WIRE_LOAD.
set wire_load Zero
if {[info exists ::env(GFBC_WIRE_LOAD)]} {
  set wire_load $::env(GFBC_WIRE_LOAD)
}
set_wire_load_mode top
set_wire_load_model -name $wire_load
puts "wire load model: $wire_load"

# data pins only
# The reset stage outputs are single unbuffered nets until placement, so
# recovery and removal are left to the placed design.
set sta_recovery_removal_checks_enabled 0

report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 3
report_checks -path_delay min -group_path_count 3 -digits 3
report_tns -digits 3
report_wns -digits 3
report_worst_slack -max -digits 3
report_worst_slack -min -digits 3

# rst_ni into the vertex table
# The table keeps its contents through reset, so its write is gated by rst_ni as data, and these
# paths decide whether a write in the clock in which rst_ni falls is stopped.
if {$top == "gfbc_reproject"} {
  set table [get_cells -quiet -filter "ref_name =~ RM_IHPSG13_*" u_mesh.*]
  if {[llength $table] == 0} {
    puts "FAIL sta: no vertex table macro found under u_mesh"
    exit 1
  }
  set table_pins [get_pins -of_objects $table -filter "direction == input"]
  report_checks -path_delay max -from [get_ports rst_ni] -to $table_pins -digits 3
  report_checks -path_delay min -from [get_ports rst_ni] -to $table_pins -digits 3
}

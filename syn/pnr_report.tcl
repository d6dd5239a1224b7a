# Routed unit figures

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# Read the extracted parasitics
set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } {
  puts "PNR missing 6_final.spef"
  exit 1
}
read_spef $spef

# Count cells and area without fillers, taps and decaps
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [regexp {^(FILLER|TAPCELL|DECAP)} [$master getName]] } {
    continue
  }
  incr cells
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
}
puts [format "PNR cells %d" $cells]
puts [format "PNR area_um2 %.1f" $area]

# Count signal nets with two or more pins and no wire
set unrouted 0
set routed 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted
  } else {
    incr routed
  }
}
puts "PNR routed_nets $routed"
puts "PNR unrouted_nets $unrouted"

# Report worst slacks per corner
foreach name $::env(CORNERS) {
  foreach {check kind} {setup max hold min} {
    set path [find_timing_paths -path_delay $kind -corner $name -group_path_count 1]
    if { [llength $path] == 0 } {
      puts "PNR no $check path at $name"
      continue
    }
    puts [format "PNR %s_ps_%s %.1f" $check $name [get_property [lindex $path 0] slack]]
  }
}
puts "PNR done"
exit 0

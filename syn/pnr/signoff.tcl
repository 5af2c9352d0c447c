# Routed unit checks per corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# Use the extracted parasitics, and stop when the flow left none
set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } {
  puts "chx_signoff: error no parasitics in $spef"
  exit 1
}
read_spef $spef

set block [ord::get_db_block]

# Count logic cells and their area, leaving out fill, tap and end caps
set cells 0
set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isFiller] || [$master isEndCap] || [$master getType] == "CORE_WELLTAP" } {
    continue
  }
  if { [string match "TAPCELL*" [$master getName]] || [string match "FILLER*" [$master getName]] } {
    continue
  }
  incr cells
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
}
puts [format "chx_signoff: cells %d" $cells]
puts [format "chx_signoff: area_um2 %.1f" $area]

# Count signal nets that connect two or more pins but carry no wire
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] != "SIGNAL" } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins >= 2 && [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts "chx_signoff: unrouted_nets $unrouted"

# Report the worst setup and hold slack at each corner
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -max -corner $corner]
  set hold [sta::worst_slack -min -corner $corner]
  puts [format "chx_signoff: corner %s setup_ps %.1f hold_ps %.1f" $corner $setup $hold]
}
puts "chx_signoff: done"

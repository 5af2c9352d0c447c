# Netlist and constraints of one timing step
set out $::env(CHX_OUT)
set name $::env(CHX_NAME)
set design $::env(CHX_DESIGN)
set platform $::env(CHX_PLATFORM)

# Read the cells, the macros, the timing models of the units inside and the netlist
foreach lib $::env(CHX_LIBS) { read_liberty $lib }
foreach macro $::env(CHX_MACROS) { read_liberty $platform/lib/NLDM/$macro.lib }
foreach model $::env(CHX_MODELS) { read_liberty $out/$model.model.lib }
if {[info commands read_lef] ne ""} {
  read_lef $platform/lef/asap7_tech_1x_201209.lef
  read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
  foreach macro $::env(CHX_MACROS) { read_lef $platform/lef/$macro.lef }
  foreach model $::env(CHX_MODELS) { read_lef $out/$model.model.lef }
}
read_verilog $::env(CHX_NETLIST)
link_design $design

# Time data pins only, because the reset tree is one unbuffered net before placement
set sta_recovery_removal_checks_enabled 0
create_clock -name clk -period $::env(CHX_PERIOD) [get_ports clk]
set_input_delay 0 -clock clk [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_output_delay 0 -clock clk [all_outputs]
set_false_path -from [get_ports rst_n]
set reset_sync [get_cells -quiet u_top/u_reset_sync/*]
if {[llength $reset_sync] > 0} { set_false_path -from $reset_sync }

# Write the worst setup path and return its slack
proc report_worst {report} {
  report_checks -path_delay max -digits 1 -group_path_count 1 -fields {fanout} > $report
  report_wns >> $report
  set text [read [open $report]]
  if {![regexp {(-?[0-9.]+)\s+slack \((MET|VIOLATED)\)} $text -> slack]} { error "no slack in $report" }
  return $slack
}

# Port buffering and net repair
source [file dirname [info script]]/synth_read.tcl
set block [ord::get_db_block]

# Time a unit alone with ideal ports, then hold its nets that reach neither a port nor an inner unit
if {$name ne "top"} {
  puts "synth: $design [report_worst $out/$name.alone.timing] ps alone"
  set held 0
  foreach net [$block getNets] {
    set boundary [llength [$net getBTerms]]
    foreach iterm [$net getITerms] {
      if {[string match chx_*_netlist [[[$iterm getInst] getMaster] getName]]} { set boundary 1 }
    }
    if {$boundary == 0 || [$net getName] in {clk rst_n}} {
      $net setDoNotTouch 1
      incr held
    }
  }
  puts "synth: $held of [llength [$block getNets]] nets held"
}

# Note the cells before the repair
set last_id 0
foreach inst [$block getInsts] {
  set master([$inst getId]) [[$inst getMaster] getName]
  set last_id [expr {max($last_id, [$inst getId])}]
}

# Buffer the ports of a unit and repair the open nets with buffers only
foreach cell [get_lib_cells */*] {
  if {![string match BUF* [get_name $cell]] && ![string match HB* [get_name $cell]]} { set_dont_use $cell }
}
set_max_fanout 16 [current_design]
if {$name ne "top"} { buffer_ports -inputs -outputs -buffer_cell BUFx2_ASAP7_75t_R }
repair_design -pre_placement -verbose

# List the cells added and resized
set list [open $out/$name.buffers w]
set added 0
set resized 0
foreach inst [$block getInsts] {
  set cell [[$inst getMaster] getName]
  if {[$inst getId] > $last_id} {
    if {![regexp {^(BUF|HB[0-9])} $cell]} { error "the repair added $cell, which is not a buffer" }
    puts $list "[$inst getName] $cell"
    incr added
  } elseif {$master([$inst getId]) ne $cell} {
    puts "synth: resized [$inst getName] from $master([$inst getId]) to $cell"
    incr resized
  }
}
close $list
puts "synth: $design $added buffers added, $resized cells resized"
write_verilog $out/$name.buffered.v

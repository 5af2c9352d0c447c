# Timing of a buffered netlist and its timing model
source [file dirname [info script]]/synth_read.tcl
puts "synth: $design [report_worst $out/$name.timing] ps buffered"
if {$name eq "top"} { exit }

# Write the timing model and a LEF abstract of it, so that OpenROAD can hold the unit as one block
set model $out/$name.model
write_timing_model -library_name ${design}_model -cell_name $design $model.lib.part
set pins [regexp -all -inline {pin\("([^"]+)"\)\s*\{\s*direction\s*:\s*(\w+)} [read [open $model.lib.part]]]
if {$pins eq ""} { error "no pins in the timing model of $design" }
set lef [open $model.lef w]
puts $lef "VERSION 5.8 ;\nBUSBITCHARS \"\[\]\" ;\nDIVIDERCHAR \"/\" ;\nMACRO $design\n  CLASS BLOCK ;"
puts $lef "  ORIGIN 0 0 ;\n  SIZE 10.8 BY 10.8 ;"
foreach {- pin direction} $pins {
  puts $lef "  PIN $pin\n    DIRECTION [string toupper $direction] ;\n    USE SIGNAL ;\n    PORT"
  puts $lef "      LAYER M4 ;\n        RECT 0 0 0.024 0.024 ;\n    END\n  END $pin"
}
puts $lef "END $design\nEND LIBRARY"
close $lef
file rename -force $model.lib.part $model.lib
puts "synth: $design model written"

# Full-build elaboration
set out $::env(CHX_OUT)
set top $::env(CHX_TOP)

# Elaborate with the hierarchy kept, the register-file macros as black boxes
puts "synth: elaborating $top"
set blackboxes {}
foreach macro $::env(CHX_MACROS) {
  yosys read_liberty -lib $::env(CHX_PLATFORM)/lib/NLDM/$macro.lib
  lappend blackboxes --blackboxed-module $macro
}
yosys read_slang --keep-hierarchy --top $top {*}$blackboxes {*}$::env(CHX_FILES)
yosys hierarchy -check -top $top
yosys write_rtlil $out/elab.il.part

# Read back each module with its numbered names and instance paths taken out
set body {}
set inside 0
set file [open $out/elab.il.part]
while {[gets $file line] >= 0} {
  if {[regexp {^module \\(\S+)} $line -> name]} {
    dict set body $name {}
    set inside 1
  } elseif {$line eq "end"} {
    set inside 0
  } elseif {$inside} {
    regsub {^(\s*cell \\chx_\w+)\$\S+} $line {\1} line
    dict append body $name [regsub -all {\$[0-9]+} $line {$}]\n
  }
}
close $file

# Check that every instance of a unit has the same module tree, so that one netlist serves all
set names [lsort [dict keys $body]]
foreach unit $::env(CHX_UNITS) {
  set instances [lsearch -all -inline -glob $names "chx_$unit\$*"]
  if {$instances eq ""} { error "no chx_$unit instance in $top" }
  set trees {}
  foreach instance $instances {
    set path [lindex [split $instance \$] 1]
    set tree {}
    foreach name $names {
      set below [lindex [split $name \$] 1]
      if {$below eq $path || [string first $path. $below] == 0} { lappend tree [dict get $body $name] }
    }
    dict set trees $tree {}
  }
  if {[dict size $trees] > 1} { error "the instances of chx_$unit differ, so they cannot share one netlist" }
  set list [open $out/$unit.modules w]
  puts $list [join $instances \n]
  close $list
  puts "synth: chx_$unit instances alike: [llength $instances]"
}
file rename -force $out/elab.il.part $out/elab.il

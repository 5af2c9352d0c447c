# Unit and glue synthesis
set out $::env(CHX_OUT)
set name $::env(CHX_NAME)
set liberty {}
foreach lib $::env(CHX_LIBS) { lappend liberty -liberty $lib }
proc instances {unit} { return [split [string trim [read [open $::out/$unit.modules]]] \n] }

# Read the elaborated build, with the units inside as black boxes of their netlists' ports
yosys read_rtlil $out/elab.il
foreach inner $::env(CHX_INNER) {
  foreach module [instances $inner] { yosys chtype -map $module chx_${inner}_netlist }
  yosys read_verilog -lib $out/$inner.ports.v
}

# Synthesize a unit flat, or the glue around the units
if {$name eq "glue"} {
  set top $::env(CHX_TOP)
  set count 1
  puts "synth: synthesizing the glue of $top"
  yosys hierarchy -top $top
  yosys synth -top $top
} else {
  set count [llength [instances $name]]
  puts "synth: synthesizing chx_$name ($count instances)"
  yosys hierarchy -top [lindex [instances $name] 0]
  yosys synth -flatten -top [lindex [instances $name] 0]
}
yosys dfflibmap -liberty $::env(CHX_SEQ_LIB)
yosys abc -D $::env(CHX_PERIOD) -constr [file dirname [info script]]/abc.constr {*}$liberty
yosys opt_clean -purge
if {$name eq "glue"} {
  yosys write_verilog -noattr $out/glue.v.part
  yosys flatten
} else {
  set top chx_${name}_netlist
  yosys rename -top $top
  yosys write_verilog -noattr $out/$name.v.part
  yosys tee -q -o $out/$name.stat stat {*}$liberty
}

# Count the cells without the unit black boxes and scope markers
set own [list =$top/t:* =$top/t:\$scopeinfo %d =$top/t:chx_*_netlist %d]
set cells [lindex [yosys tee -q -s result.string select -count {*}$own] 0]
if {![string is integer -strict $cells]} { error "no cell count for $name" }
set file [open $out/$name.cells w]
puts $file "$count $cells"
close $file
puts "synth: $name has $cells cells"

# Write the ports alone, which is all that the units around it read
if {$name ne "glue"} {
  yosys blackbox =$top
  yosys select =$top
  yosys write_verilog -noattr -blackboxes -selected $out/$name.ports.v
}
file rename -force $out/$name.v.part $out/$name.v


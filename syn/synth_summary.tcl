# Synthesis summary
set out $::env(CHX_OUT)
proc contents {path} { return [read [open $path]] }
proc lines {path} { return [llength [split [string trim [contents $path]] \n]] }
proc slack {report} {
  if {![regexp {(-?[0-9.]+)\s+slack \((MET|VIOLATED)\)} [contents $report] -> slack]} { error "no slack in $report" }
  return $slack
}

# Give each unit alone and with its ports buffered, then the paths between units and the whole build
set format "%-18s %9s %10s %8s %10s %15s"
puts [format $format unit instances cells buffers alone "ports buffered"]
set total 0
set worst [list Inf]
set alone_worst Inf
foreach unit $::env(CHX_UNITS) {
  lassign [contents $out/$unit.cells] count cells
  set buffers [lines $out/$unit.buffers]
  set alone [slack $out/$unit.alone.timing]
  set buffered [slack $out/$unit.timing]
  puts [format $format $unit $count $cells $buffers $alone $buffered]
  set total [expr {$total + ($cells + $buffers) * $count}]
  set alone_worst [expr {min($alone_worst, $alone)}]
  if {$buffered < [lindex $worst 0]} { set worst [list $buffered "inside chx_$unit" $out/$unit.timing] }
}
if {$::env(CHX_ASSEMBLED)} {
  lassign [contents $out/glue.cells] - cells
  set buffers [lines $out/top.buffers]
  set between [slack $out/top.timing]
  puts [format $format "between units" 1 $cells $buffers "" $between]
  if {$between < [lindex $worst 0]} { set worst [list $between "between units" $out/top.timing] }
  puts [format $format $::env(CHX_TOP) "" [expr {$total + $cells + $buffers}] "" "" [lindex $worst 0]]
}

# Show the worst path and fail on negative slack
lassign $worst slack where report
puts "synth: worst path $where, $slack ps"
puts [join [regexp -all -inline -line {^(?:Startpoint|Endpoint):.*$} [contents $report]] \n]
if {$slack < 0 || $alone_worst < 0} {
  puts "synth: FAIL, negative slack at $::env(CHX_PERIOD) ps"
  exit 1
}
puts "synth: PASS, worst slack $slack ps at $::env(CHX_PERIOD) ps (unplaced, ideal clock, data pins)"

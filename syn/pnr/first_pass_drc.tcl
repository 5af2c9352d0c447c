# Router first-pass violations by cell

# Route one pass from the global routing result
read_db $::env(CHX_GRT_ODB)
set report $::env(CHX_DRC_REPORT)
puts "first_pass: routing one pass of [file tail $::env(CHX_GRT_ODB)]"
detailed_route -output_drc $report -droute_end_iter 0 -verbose 0

set block [ord::get_db_block]
set dbu [$block getDefUnits]

# Name the instance pins a net owns at a point, as instance and pin
proc pins_at {block net_name x y} {
  set net [$block findNet $net_name]
  if { $net eq "NULL" } {
    return {}
  }
  set found {}
  foreach iterm [$net getITerms] {
    set box [[$iterm getInst] getBBox]
    if { $x >= [$box xMin] && $x <= [$box xMax] && $y >= [$box yMin] && $y <= [$box yMax] } {
      lappend found [list [[$iterm getInst] getName] [[[$iterm getInst] getMaster] getName]]
    }
  }
  return $found
}

# Sort each violation by the cells whose pins it touches
set classes [dict create]
set masters [dict create]
set type ""
set sources ""
set handle [open $report r]
while { [gets $handle line] >= 0 } {
  if { [regexp {violation type: (\S+)} $line -> type] } {
    continue
  }
  if { [regexp {srcs: (.*)} $line -> sources] } {
    continue
  }
  if {
    ![regexp {bbox = \(([-0-9.]+), ([-0-9.]+)\) - \(([-0-9.]+), ([-0-9.]+)\) on Layer (\S+)} \
      $line -> x1 y1 x2 y2 layer]
  } {
    continue
  }

  # Count a keep-out once, as the router also lists its two edges
  if { $type eq "Lef58EolKeepOut" && $y1 == $y2 } {
    continue
  }
  if { $type eq "Recheck" } {
    dict incr classes "Recheck $layer"
    continue
  }

  set x [expr { round(($x1 + $x2) / 2.0 * $dbu) }]
  set y [expr { round(($y1 + $y2) / 2.0 * $dbu) }]
  set touched {}
  foreach source $sources {
    if { [regexp {net:(\S+)} $source -> net_name] } {
      lappend touched {*}[pins_at $block $net_name $x $y]
    }
  }
  set instances [lsort -unique [lmap pin $touched { lindex $pin 0 }]]
  if { [llength $touched] >= 2 && [llength $instances] == 1 } {
    set kind "two pins of one cell"
    dict incr masters [lindex [lindex $touched 0] 1]
  } elseif { [llength $instances] >= 2 } {
    set kind "pins of two cells"
  } else {
    set kind "wire or one pin"
  }
  dict incr classes "$type $layer, $kind"
}
close $handle

# Print the counts, largest first
foreach {key count} [lsort -stride 2 -index 1 -integer -decreasing [dict get $classes]] {
  puts "first_pass: $count $key"
}
foreach {key count} [lsort -stride 2 -index 1 -integer -decreasing [dict get $masters]] {
  puts "first_pass: cell $key $count"
}
puts "first_pass: done"

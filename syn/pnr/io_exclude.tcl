# Keep unit pins clear of the macros

# A macro near the die edge leaves no vertical route over it, because its obstructions cover Metal1
# to Metal4. Pins behind it are therefore excluded, with the macro halo and a routing channel added.
set block [ord::get_db_block]
set die [$block getDieArea]
set dbu [$block getDbUnitsPerMicron]
set die_width [expr {[$die xMax] / double($dbu)}]
set die_height [expr {[$die yMax] / double($dbu)}]
set halo $::env(MRL_MACRO_HALO)
set reach [expr {3 * $halo}]
set excludes {}

# Find each edge a macro shadows
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]
  set left [expr {[$box xMin] / double($dbu) - $halo}]
  set right [expr {[$box xMax] / double($dbu) + $halo}]
  set bottom [expr {[$box yMin] / double($dbu) - $halo}]
  set top [expr {[$box yMax] / double($dbu) + $halo}]
  set x_span [format "%.0f-%.0f" [expr {max(0, $left)}] [expr {min($die_width, $right)}]]
  set y_span [format "%.0f-%.0f" [expr {max(0, $bottom)}] [expr {min($die_height, $top)}]]
  if {$left < $reach} {
    lappend excludes -exclude left:$y_span
  }
  if {$die_width - $right < $reach} {
    lappend excludes -exclude right:$y_span
  }
  if {$bottom < $reach} {
    lappend excludes -exclude bottom:$x_span
  }
  if {$die_height - $top < $reach} {
    lappend excludes -exclude top:$x_span
  }
}

# Hand the spans to the pin placer
if {[llength $excludes] > 0} {
  puts "io_exclude: $excludes"
  set ::env(PLACE_PINS_ARGS) [concat [env_var_or_empty PLACE_PINS_ARGS] $excludes]
}

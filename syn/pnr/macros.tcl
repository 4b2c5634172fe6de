# ============================================================================
# macros.tcl : delay line SRAMs along the top edge of the core
# ============================================================================

# Both macros carry all their signal pins on the bottom edge, so they sit
# side by side in the top left corner with the pins facing the core. The
# calibration unit, their only user, gathers below them in placement.
set block  [ord::get_db_block]
set core   [$block getCoreArea]
set micron [$block getDbUnitsPerMicron]

set core_left   [expr {double([$core xMin]) / $micron}]
set core_bottom [expr {double([$core yMin]) / $micron}]
set core_right  [expr {double([$core xMax]) / $micron}]
set core_top    [expr {double([$core yMax]) / $micron}]

# Site and row pitch of the kit
set site_width 0.48
set row_height 3.78

# Gap to the core edge and between the macros, and a band around each
# macro kept free of cells so that the router reaches its pins
set edge_gap  10.0
set macro_gap 30.0
set halo      10.0

proc snap {value pitch} {
  return [expr {floor($value / $pitch) * $pitch}]
}

set macros [list]
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros $inst
  }
}
set macros [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $macros]
if {[llength $macros] != 2} {
  error "macros.tcl: [llength $macros] macros found, 2 expected"
}

set x [expr {$core_left + $edge_gap}]
foreach inst $macros {
  set master [$inst getMaster]
  set width  [expr {double([$master getWidth]) / $micron}]
  set height [expr {double([$master getHeight]) / $micron}]
  set left   [expr {$core_left + [snap [expr {$x - $core_left}] $site_width]}]
  set bottom [expr {$core_bottom + \
                    [snap [expr {$core_top - $edge_gap - $height - $core_bottom}] $row_height]}]
  place_macro -macro_name [$inst getName] -location [list $left $bottom] -orientation R0

  set box [list [expr {max($left - $halo, $core_left)}] [expr {max($bottom - $halo, $core_bottom)}] \
                [expr {min($left + $width + $halo, $core_right)}] \
                [expr {min($bottom + $height + $halo, $core_top)}]]
  odb::dbBlockage_create $block {*}[lmap value $box { expr {round($value * $micron)} }]

  set x [expr {$left + $width + $macro_gap}]
}

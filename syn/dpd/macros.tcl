# ============================================================================
# macros.tcl : alignment line and bin sum SRAMs on the core edges
# ============================================================================

# Every macro carries all its signal pins on the bottom edge. The three line
# macros sit side by side in the top left corner with the pins facing the
# core, where the capture unit gathers. The eight bin macros form two rows
# of four along the bottom edge that face each other across a channel for
# the accumulator: the lower row is mirrored (MX) so that its pins face up.
# The gaps between the upper row's macros let the accumulator's other nets
# through.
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

# Gap to the core edge and between the line macros, the least gap between
# bin macros in a row, the channel between the two bin rows, and a band
# around each macro kept free of cells so that the router reaches its pins
set edge_gap      10.0
set macro_gap     30.0
set bin_gap_least 60.0
set channel       150.0
set halo          10.0

proc snap {value pitch} {
  return [expr {floor($value / $pitch) * $pitch}]
}

proc macros_of {block master_name} {
  set found [list]
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {[$master isBlock] && [$master getName] eq $master_name} {
      lappend found $inst
    }
  }
  return [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $found]
}

set line_macros [macros_of $block RM_IHPSG13_2P_256x32_c2_bm_bist]
set bin_macros  [macros_of $block RM_IHPSG13_2P_64x32_c2]
if {[llength $line_macros] != 3 || [llength $bin_macros] != 8} {
  error "macros.tcl: [llength $line_macros] line and [llength $bin_macros] bin macros found,\
         3 and 8 expected"
}
set macro_count 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    incr macro_count
  }
}
if {$macro_count != 11} {
  error "macros.tcl: $macro_count macros found, 11 expected"
}

# Places one macro with its lower left corner on the site and row grid, and
# blocks its halo for placement. The halo is taken from where the macro
# ends up, because it may be moved to align its pins with the tracks.
proc place_one {inst left bottom orientation} {
  global block micron site_width row_height halo
  global core_left core_bottom core_right core_top
  set left   [expr {$core_left + [snap [expr {$left - $core_left}] $site_width]}]
  set bottom [expr {$core_bottom + [snap [expr {$bottom - $core_bottom}] $row_height]}]
  place_macro -macro_name [$inst getName] -location [list $left $bottom] \
    -orientation $orientation

  set placed [$inst getBBox]
  set edges  [lmap value [list [$placed xMin] [$placed yMin] [$placed xMax] [$placed yMax]] {
    expr {double($value) / $micron}
  }]
  lassign $edges left bottom right top
  set box [list [expr {max($left - $halo, $core_left)}] [expr {max($bottom - $halo, $core_bottom)}] \
                [expr {min($right + $halo, $core_right)}] [expr {min($top + $halo, $core_top)}]]
  odb::dbBlockage_create $block {*}[lmap value $box { expr {round($value * $micron)} }]
  return $edges
}

# ----------------------------------------------------------------------------
# Alignment line
# ----------------------------------------------------------------------------
set x [expr {$core_left + $edge_gap}]
foreach inst $line_macros {
  set master [$inst getMaster]
  set height [expr {double([$master getHeight]) / $micron}]
  lassign [place_one $inst $x [expr {$core_top - $edge_gap - $height}] R0] \
    left bottom right top
  set x [expr {$right + $macro_gap}]
}

# ----------------------------------------------------------------------------
# Bin sums
# ----------------------------------------------------------------------------
set bin_master [[lindex $bin_macros 0] getMaster]
set bin_width  [expr {double([$bin_master getWidth]) / $micron}]
set bin_height [expr {double([$bin_master getHeight]) / $micron}]
set bin_gap    [expr {($core_right - $core_left - 2 * $edge_gap - 4 * $bin_width) / 3}]
if {$bin_gap < $bin_gap_least} {
  error "macros.tcl: core [expr {$core_right - $core_left}] um wide leaves [format %.1f $bin_gap] um\
         between bin macros, $bin_gap_least um needed"
}

# First four in the lower row, mirrored, the other four above the channel
set lower_bottom [expr {$core_bottom + $edge_gap}]
set upper_bottom [expr {$lower_bottom + $bin_height + $channel}]
foreach {row bottom orientation} [list 0 $lower_bottom MX 1 $upper_bottom R0] {
  for {set column 0} {$column < 4} {incr column} {
    set inst [lindex $bin_macros [expr {4 * $row + $column}]]
    set x [expr {$core_left + $edge_gap + $column * ($bin_width + $bin_gap)}]
    place_one $inst $x $bottom $orientation
  }
}

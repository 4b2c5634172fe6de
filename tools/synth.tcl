# ============================================================================
# synth.tcl : gatesyn synthesis of one build at one corner
# ============================================================================

# ----------------------------------------------------------------------------
# Arguments
# ----------------------------------------------------------------------------
# Words come in pairs of key and value. Keys of the second list may repeat.
set single_keys {top filelist sdc out threads macros stages}
set list_keys   {lib lef param units dont_use reset}

foreach key $single_keys { set option($key) "" }
foreach key $list_keys   { set option($key) [list] }
set option(threads) 1

if {[llength $argv] % 2 != 0} {
  error "synth.tcl: arguments come in key and value pairs"
}
foreach {key value} $argv {
  if {$key in $single_keys} {
    set option($key) $value
  } elseif {$key in $list_keys} {
    lappend option($key) $value
  } else {
    error "synth.tcl: unknown key '$key'"
  }
}
foreach key {top filelist sdc out} {
  if {$option($key) eq ""} { error "synth.tcl: '$key' is required" }
}
if {[llength $option(lib)] == 0} { error "synth.tcl: at least one 'lib' is required" }

# Sources from the file list, one path a line, '//' and '#' start comments.
# A line '-f LIST' reads LIST in its place, its paths also from the current
# folder. A source named twice is refused, because a package read twice is an
# error in some tools.
proc read_file_list {path {depth 0}} {
  if {$depth > 8} { error "synth.tcl: file lists nested too deep at $path" }
  if {![file exists $path]} { error "synth.tcl: missing file list $path" }
  set channel [open $path r]
  set files [list]
  foreach line [split [read $channel] "\n"] {
    regsub {(//|#).*$} $line {} line
    set line [string trim $line]
    if {$line eq ""} { continue }
    if {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      lappend files {*}[read_file_list $nested [expr {$depth + 1}]]
      continue
    }
    if {[string match {+*} $line] || [string match {-*} $line]} {
      error "synth.tcl: option '$line' in $path is not supported"
    }
    if {![file exists $line]} { error "synth.tcl: $path names a missing file $line" }
    lappend files $line
  }
  close $channel
  if {[llength $files] == 0} { error "synth.tcl: $path names no source" }
  return $files
}

set sources [read_file_list $option(filelist)]
foreach source $sources {
  if {[llength [lsearch -exact -all $sources $source]] > 1} {
    error "synth.tcl: $option(filelist) names $source more than once"
  }
}
set reports [file join $option(out) reports]
file mkdir $reports

# ----------------------------------------------------------------------------
# Libraries
# ----------------------------------------------------------------------------
# The first Liberty file sets the time unit, so the standard cells come
# before the macros.
foreach lib $option(lib) {
  if {![file exists $lib]} { error "synth.tcl: missing Liberty file $lib" }
  read_liberty $lib
}
if {[llength $option(dont_use)] > 0} {
  set_dont_use $option(dont_use)
}
foreach lef $option(lef) {
  if {![file exists $lef]} { error "synth.tcl: missing LEF file $lef" }
  read_lef $lef
}
set_thread_count $option(threads)

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
# Registers keep their polarity so that the netlist can be proved against
# the RTL register by register. Each unit stays a module of its own, which
# gives the cell and area figures by unit.
set_design_rules -same_polarity
if {[llength $option(reset)] > 0} {
  set_reset_inputs $option(reset)
}

# Unit instances are given as paths with '/'. Only the units are kept, so in
# the flat names every level above a unit is joined by the flatten separator.
set units [list]
foreach pair $option(units) {
  set fields [split $pair =]
  if {[llength $fields] != 2} { error "synth.tcl: unit '$pair' is not instance=module" }
  lassign $fields path module
  lappend units [list [string map {/ .} $path] $module]
}
if {[llength $units] > 0} {
  set_keep_hierarchy [lsort -unique [lmap unit $units { lindex $unit 1 }]]
}

set rtl_options [list -top $option(top) -define SYNTHESIS]
foreach param $option(param) {
  lappend rtl_options -parameter $param
}
read_rtl {*}$rtl_options $sources

read_sdc $option(sdc)

# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------
# The inner stages guide the equivalence check and leave the netlist as it is
if {$option(stages) ne ""} {
  file delete -force $option(stages)
  synthesize -stages $option(stages)
} else {
  synthesize
}

write_netlist [file join $option(out) $option(top).v]

# ----------------------------------------------------------------------------
# Whole design
# ----------------------------------------------------------------------------
report_results                             > [file join $reports results.txt]
report_cell_usage                          > [file join $reports cells.txt]
report_memories                            > [file join $reports memories.txt]
report_estimate -path_count 4              > [file join $reports estimate.txt]
report_checks -path_count 50 -format end   > [file join $reports endpoints.txt]
report_checks                              > [file join $reports worst_path.txt]
report_checks -from [all_inputs]           > [file join $reports input_path.txt]
report_checks -to [all_outputs]            > [file join $reports output_path.txt]
report_check_types                         > [file join $reports design_rules.txt]
report_self_check                          > [file join $reports self_check.txt]

# Every kept register must hold its own value. The exceptions are registers
# with an asynchronous set, which synthesis builds from flip-flops with a
# clear that store the complement, and bits joined to the complement of an
# equal register.
set record [file join $reports registers.tsv]
write_register_record $record
set channel [open $record r]
set inverted [list]
foreach line [split [read $channel] "\n"] {
  lassign [split $line "\t"] source fate instance pin polarity
  if {$fate eq "kept" && $polarity eq "inverted" &&
      ![regexp {\$_DFFE?_[PN][PN]1} $instance]} {
    lappend inverted $source
  }
}
close $channel
if {[llength $inverted] > 0} {
  error "synth.tcl: [llength $inverted] registers hold their complement, such as\
         [lindex $inverted 0]; see $record"
}

# Macros, with the paths into and out of each
set macro_lines [list]
file delete [file join $reports macro_paths.txt]
foreach macro [get_cells -filter {is_macro == true}] {
  set name [get_full_name $macro]
  lappend macro_lines [format "%-60s %-36s %12.1f" $name [get_property $macro ref_name] \
                         [get_property $macro area]]
  set inputs  [get_pins -of_objects $macro -filter {direction == input}]
  set outputs [get_pins -of_objects $macro -filter {direction == output}]
  report_checks -to $inputs       >> [file join $reports macro_paths.txt]
  report_checks -through $outputs >> [file join $reports macro_paths.txt]
}
set channel [open [file join $reports macros.txt] w]
puts $channel [join $macro_lines "\n"]
close $channel
if {$option(macros) ne "" && [llength $macro_lines] != $option(macros)} {
  error "synth.tcl: [llength $macro_lines] macro instances, $option(macros) expected"
}

# ----------------------------------------------------------------------------
# Units
# ----------------------------------------------------------------------------
# The longest path of a unit is the worst one that ends at a register or
# macro pin inside it, or that starts inside it and ends at an output port.
# These are timed on the netlist with an ideal clock and wires by fan-out,
# before layout repairs anything, so they come out later than the estimate
# of the layout in FLOW-040. Failing counts the unit's endpoints below zero.
proc path_fields {file} {
  set channel [open $file r]
  set text [read $channel]
  close $channel
  set fields [dict create start - end - arrival - slack -]
  if {[regexp {Endpoint (\S+), slack (\S+)} $text -> end slack]} {
    dict set fields end $end
    dict set fields slack $slack
  }
  if {[regexp {Startpoint (\S+),} $text -> start]} {
    dict set fields start $start
  }
  if {[regexp {(\S+)\s+arrival at} $text -> arrival]} {
    dict set fields arrival $arrival
  }
  return $fields
}

set endpoints [concat [all_registers -data_pins] \
                      [get_pins -of_objects [get_cells -filter {is_macro == true}] \
                                -filter {direction == input}]]
set unit_lines [list [format "%-12s %-14s %8s %12s %9s %9s %7s  %s" unit instance cells area \
                        arrival slack failing "start -> end"]]
foreach unit $units {
  lassign $unit instance module
  set prefix "$instance/"
  set cells [get_cells $instance/*]
  if {[llength $cells] == 0} { error "synth.tcl: unit $instance ($module) has no cells" }
  set area 0.0
  foreach cell $cells {
    set area [expr {$area + [get_property $cell area]}]
  }

  set unit_ends [list]
  set failing 0
  foreach pin $endpoints {
    if {[string first $prefix [get_full_name $pin]] == 0} {
      lappend unit_ends $pin
      if {[get_property $pin slack_max] < 0} { incr failing }
    }
  }
  set file_in  [file join $reports path_$module.txt]
  set file_out [file join $reports path_${module}_ports.txt]
  report_checks -to $unit_ends > $file_in
  set worst [path_fields $file_in]

  set unit_starts [list]
  foreach pin [all_registers -clock_pins] {
    if {[string first $prefix [get_full_name $pin]] == 0} { lappend unit_starts $pin }
  }
  report_checks -from $unit_starts -to [all_outputs] > $file_out
  set to_port [path_fields $file_out]
  if {[dict get $to_port slack] ne "-" &&
      ([dict get $worst slack] eq "-" || [dict get $to_port slack] < [dict get $worst slack])} {
    set worst $to_port
  }

  lappend unit_lines [format "%-12s %-14s %8d %12.1f %9s %9s %7d  %s -> %s" $module $instance \
                        [llength $cells] $area [dict get $worst arrival] [dict get $worst slack] \
                        $failing [dict get $worst start] [dict get $worst end]]
}
set channel [open [file join $reports units.txt] w]
puts $channel [join $unit_lines "\n"]
close $channel

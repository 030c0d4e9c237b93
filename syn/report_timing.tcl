# Unit size and timing report

source $::env(SCRIPTS_DIR)/load.tcl

set stage $::env(PLM_STAGE)
set unit $::env(DESIGN_NAME)
set stage_files [dict create \
  synth {1_synth.odb 1_synth.sdc} \
  place {3_place.odb 3_place.sdc} \
  cts {4_cts.odb 4_cts.sdc} \
  final {6_final.odb 6_final.sdc}]
if {![dict exists $stage_files $stage]} {
  error "unknown stage $stage, expected one of [dict keys $stage_files]"
}
lassign [dict get $stage_files $stage] design_file sdc_file
load_design $design_file $sdc_file

# Time the final layout with the parasitics the flow extracted from its wires
# The reset net is still unbuffered after synthesis, so recovery and removal checks would only
# report its slew. They are checked from placement on.
if {$stage eq "synth"} {
  sta::set_recovery_removal_checks_enabled 0
} elseif {$stage eq "final"} {
  set spef_file $::env(RESULTS_DIR)/6_final.spef
  if {![file exists $spef_file]} {
    error "no extracted parasitics $spef_file"
  }
  read_spef $spef_file
} else {
  estimate_parasitics -placement
}

# Count cells, flops and macros
# Each count is also kept per top-level instance, which a netlist with kept
# modules or assembled parts names before its first slash. Copies that differ
# only in their indices are counted together.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cell_count 0
set flop_count 0
set macro_count 0
set area 0.0
set parts [dict create]
set part_instances [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {[string match "ENDCAP*" $type] || [string match "CORE_SPACER" $type] ||
      [string match "CORE_WELLTAP" $type]} {
    continue
  }
  set cell_area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  set flop 0
  set macro 0
  if {$type eq "BLOCK"} {
    set macro 1
  } elseif {[$master isSequential]} {
    set flop 1
  }
  incr cell_count
  incr flop_count $flop
  incr macro_count $macro
  set area [expr {$area + $cell_area}]

  set name [string map {\\ ""} [$inst getName]]
  set slash [string first "/" $name]
  set instance [expr {$slash < 0 ? "(top)" : [string range $name 0 [expr {$slash - 1}]]}]
  regsub -all {\[[0-9]+\]} $instance {[*]} part
  if {![dict exists $parts $part]} {
    dict set parts $part {0 0 0 0.0}
  }
  lassign [dict get $parts $part] part_cells part_flops part_macros part_area
  dict set parts $part [list [expr {$part_cells + 1}] [expr {$part_flops + $flop}] \
    [expr {$part_macros + $macro}] [expr {$part_area + $cell_area}]]
  dict set part_instances $part $instance 1
}

# Count the cells a path passes through after its start
proc logic_levels {path_end} {
  set levels 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {[get_property $pin is_port]} {
      continue
    }
    if {[get_property $pin direction] eq "output"} {
      incr levels
    }
  }
  set start [get_property $path_end startpoint]
  if {![get_property $start is_port]} {
    incr levels -1
  }
  return $levels
}

proc path_line {path_end} {
  format "%9.1f  %3d  %s -> %s" [get_property $path_end slack] [logic_levels $path_end] \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]
}

# Find the worst setup paths at WC and the worst hold path at BC
# A new search frees the paths of the previous one, so each result is read out first.
proc worst_paths {delay corner count} {
  set path_ends [find_timing_paths -path_delay $delay -corner $corner \
    -group_path_count $count -endpoint_path_count 1 -sort_by_slack]
  if {[llength $path_ends] == 0} {
    error "no constrained $delay paths at $corner"
  }
  set lines {}
  foreach path_end [lrange $path_ends 0 [expr {$count - 1}]] {
    lappend lines [path_line $path_end]
  }
  return [list [get_property [lindex $path_ends 0] slack] $lines]
}

# Time the clear and preset arcs
# Before placement the worst slacks are those of the data paths, and the paths through the
# unbuffered reset net are reported on their own. From placement on they count in the worst
# slacks as well.
proc set_clear_arcs {enabled} {
  set ::sta_preset_clear_arcs_enabled $enabled
}

set_clear_arcs [expr {$stage ne "synth"}]
lassign [worst_paths max WC 3] wns setup_lines
lassign [worst_paths min BC 1] whs hold_lines

# Find the worst register to output path at WC
proc worst_slack_line {path_ends} {
  if {[llength $path_ends] == 0} {
    return "none"
  }
  return [string trim [path_line [lindex $path_ends 0]]]
}

set output_line [worst_slack_line [find_timing_paths -path_delay max -corner WC \
  -from [all_registers] -to [all_outputs] -group_path_count 1 -endpoint_path_count 1 \
  -sort_by_slack]]

# Find the worst paths through the clear and preset pins
set_clear_arcs 1
set async_pins [all_registers -async_pins]
set clear_setup_line none
set clear_hold_line none
if {[llength $async_pins] > 0} {
  set clear_setup_line [worst_slack_line [find_timing_paths -path_delay max -corner WC \
    -through $async_pins -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]]
  set clear_hold_line [worst_slack_line [find_timing_paths -path_delay min -corner BC \
    -through $async_pins -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]]
}

# Write the report
set report_file $::env(REPORTS_DIR)/plm_timing_$stage.txt
set out [open $report_file w]
puts $out "unit $unit, stage $stage"
puts $out [format "cells %d, flops %d, macros %d, area %.1f um2" \
  $cell_count $flop_count $macro_count $area]
puts $out [format "worst setup slack WC %.1f ps, worst hold slack BC %.1f ps" $wns $whs]
puts $out "worst register to output path WC: $output_line"
puts $out "worst setup path through a clear pin WC: $clear_setup_line"
puts $out "worst hold path through a clear pin BC: $clear_hold_line"
puts $out "\nworst setup paths at WC (slack ps, levels, start -> end)"
puts $out [join $setup_lines "\n"]
puts $out "\nworst hold path at BC (slack ps, levels, start -> end)"
puts $out [join $hold_lines "\n"]
if {[dict size $parts] > 1} {
  puts $out "\ncells by top-level instance (instance, copies, cells, flops, macros, area um2)"
  foreach part [lsort [dict keys $parts]] {
    lassign [dict get $parts $part] part_cells part_flops part_macros part_area
    set copies [dict size [dict get $part_instances $part]]
    puts $out [format "%-28s %3d %8d %7d %6d %10.1f" $part $copies $part_cells $part_flops \
      $part_macros $part_area]
  }
}
close $out

set_clear_arcs [expr {$stage ne "synth"}]
report_checks -path_delay max -corner WC -group_path_count 3 -endpoint_path_count 1 \
  -fields {slew cap fanout} -digits 1 > $::env(REPORTS_DIR)/plm_paths_$stage.txt
report_checks -path_delay min -corner BC -digits 1 >> $::env(REPORTS_DIR)/plm_paths_$stage.txt
report_checks -path_delay max -corner WC -from [all_registers] -to [all_outputs] \
  -fields {slew cap fanout} -digits 1 >> $::env(REPORTS_DIR)/plm_paths_$stage.txt
set_clear_arcs 1
if {[llength $async_pins] > 0} {
  report_checks -path_delay max -corner WC -through $async_pins -fields {slew cap fanout} \
    -digits 1 >> $::env(REPORTS_DIR)/plm_paths_$stage.txt
}
set_clear_arcs [expr {$stage ne "synth"}]

# Check the routed layout at both corners
# Each check is summed over its failing endpoints, one path each. A net is
# unrouted when it connects two or more pins and has no wire.
proc corner_check {delay corner} {
  set worst [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 \
    -endpoint_path_count 1 -sort_by_slack]
  if {[llength $worst] == 0} {
    error "no constrained $delay paths at $corner"
  }
  set worst_slack [get_property [lindex $worst 0] slack]
  set failing [find_timing_paths -path_delay $delay -corner $corner -slack_max 0 \
    -group_path_count 1000000 -endpoint_path_count 1]
  set total 0.0
  foreach path_end $failing {
    set total [expr {$total + [get_property $path_end slack]}]
  }
  return [format "%.1f ps, total %.1f ps, %d endpoints" $worst_slack $total [llength $failing]]
}

proc clock_latency {corner} {
  sta::redirect_string_begin
  report_clock_latency -clocks [get_clocks clk_i] -scenes $corner
  set text [sta::redirect_string_end]
  if {![regexp {\n\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency\n} $text -> early late]} {
    error "cannot read the clock latency at $corner from:\n$text"
  }
  return [format "%.1f to %.1f ps" $early $late]
}

if {$stage eq "final"} {
  set core [$block getCoreArea]
  set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]
  set unrouted 0
  set hold_buffers 0
  foreach net [$block getNets] {
    if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
      continue
    }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$pins >= 2 && [$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  foreach inst [$block getInsts] {
    if {[string match "hold*" [$inst getName]]} {
      incr hold_buffers
    }
  }
  set out [open $report_file a]
  puts $out "\nfinal checks"
  puts $out [format "utilization %.1f %%, core area %.1f um2" [expr {100.0 * $area / $core_area}] \
    $core_area]
  foreach corner {WC BC} {
    puts $out "setup $corner [corner_check max $corner]"
    puts $out "hold $corner [corner_check min $corner]"
    puts $out "clock latency $corner [clock_latency $corner]"
  }
  puts $out "unrouted nets $unrouted"
  puts $out "hold buffers $hold_buffers"
  close $out
}

# Write the summary row
set row [format "%-20s %-6s %8d %7d %6d %10.1f %9.1f %9.1f" $unit $stage $cell_count \
  $flop_count $macro_count $area $wns $whs]
set row_file [open $::env(PLM_SUMMARY) w]
puts $row_file $row
close $row_file

puts [exec cat $report_file]

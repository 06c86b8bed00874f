# Timing at the WC and BC corners and size of the synthesized kh_nic netlist.

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# AS MAPPED
# ABC sizes every gate without seeing its load, so a net with tens of macro
# pins reads as a gate delay of nanoseconds. The flow buffers and sizes such
# nets at placement with repair_design, and the same command runs here before
# the figures below. The as-mapped setup figures are kept in the summary.
# Each unit's reset copy drives its unit through one such net, but
# repair_design buffers nothing before placement, so those nets keep their
# unbuffered delay here. The summary also gives setup with the paths from the
# reset copies left out, and the unit layouts time the buffered trees.
set mapped_wns [sta::worst_slack -max]
set mapped_tns [sta::total_negative_slack -max]
set repair_count [llength [get_cells *]]
repair_design
set repair_count [expr { [llength [get_cells *]] - $repair_count }]

set out_dir $::env(KH_REPORT_DIR)
set path_limit 20
set endpoint_limit 200000

# UNIT OF AN INSTANCE OR PIN
# The netlist is flat, so the unit is the first instance name in the path.
# A pin without an instance is a block port.
proc unit_of { name { is_pin 1 } } {
  if { [regexp {^(u_[A-Za-z0-9_]+)[./]} $name match unit] } {
    return $unit
  }
  if { $is_pin && [string first "/" $name] < 0 } {
    return "port"
  }
  return "top"
}

proc pin_name { pin } {
  return [get_full_name $pin]
}

# CELL COUNT AND AREA
set block [ord::get_db_block]
set cells_total 0
set macros_total 0
set area_total 0.0
set flops_total 0
set latches_total 0
array set unit_cells {}
array set unit_area {}
array set unit_flops {}
array set macro_count {}
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set master_name [$master getName]
  set area [expr { double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu) }]
  set unit [unit_of [$inst getName] 0]
  incr cells_total
  set area_total [expr { $area_total + $area }]
  if { ![info exists unit_cells($unit)] } {
    set unit_cells($unit) 0
    set unit_area($unit) 0.0
    set unit_flops($unit) 0
  }
  incr unit_cells($unit)
  set unit_area($unit) [expr { $unit_area($unit) + $area }]
  if { [$master isBlock] } {
    incr macros_total
    if { ![info exists macro_count($master_name)] } {
      set macro_count($master_name) 0
    }
    incr macro_count($master_name)
  } elseif { [string match "DFF*" $master_name] } {
    incr flops_total
    incr unit_flops($unit)
  } elseif { [string match "DHL*" $master_name] || [string match "DLL*" $master_name] } {
    incr latches_total
  }
}

# ENDPOINT SLACKS
set paths [find_timing_paths -path_delay max -sort_by_slack \
  -group_path_count $endpoint_limit -endpoint_path_count 1 -slack_max 0]
set failing 0
set tns 0.0
array set unit_tns {}
array set unit_failing {}
array set unit_worst {}
foreach path $paths {
  set slack [get_property $path slack]
  set start [pin_name [get_property $path startpoint]]
  set end [pin_name [get_property $path endpoint]]
  set unit [unit_of $end]
  incr failing
  set tns [expr { $tns + $slack }]
  if { ![info exists unit_failing($unit)] } {
    set unit_failing($unit) 0
    set unit_tns($unit) 0.0
    set unit_worst($unit) [list $slack $start $end]
  }
  incr unit_failing($unit)
  set unit_tns($unit) [expr { $unit_tns($unit) + $slack }]
}

# SUMMARY
set summary [open $out_dir/synth_timing.txt w]
set wns [sta::worst_slack -max]
set hold_wc [sta::worst_slack -min -corner WC]
set hold_bc [sta::worst_slack -min -corner BC]
puts $summary "design            $::env(DESIGN_NAME) ($::env(DESIGN_NICKNAME))"
puts $summary "clock period      [format %.0f [get_property [lindex [all_clocks] 0] period]] ps"
puts $summary "setup WNS         [format %.1f $wns] ps"
puts $summary "setup TNS         [format %.1f $tns] ps"
puts $summary "failing endpoints $failing"
puts $summary "hold WNS WC       [format %.1f $hold_wc] ps"
puts $summary "hold WNS BC       [format %.1f $hold_bc] ps"
puts $summary "as mapped WNS     [format %.1f $mapped_wns] ps"
puts $summary "as mapped TNS     [format %.1f $mapped_tns] ps"
puts $summary "repair_design     $repair_count cells added"
puts $summary "cells             $cells_total"
puts $summary "flops             $flops_total"
puts $summary "latches           $latches_total"
puts $summary "macros            $macros_total"
puts $summary "area              [format %.1f $area_total] um2"
puts $summary ""

puts $summary "macro                count"
foreach name [lsort [array names macro_count]] {
  puts $summary [format "%-20s %5d" $name $macro_count($name)]
}
puts $summary ""

puts $summary "unit       cells    flops      area_um2  failing   tns_ps  worst_ps  worst_start -> worst_end"
foreach unit [lsort -unique [concat [array names unit_cells] [array names unit_failing]]] {
  if { ![info exists unit_cells($unit)] } {
    set unit_cells($unit) 0
    set unit_area($unit) 0.0
    set unit_flops($unit) 0
  }
  set line [format "%-10s %6d %8d %12.1f" $unit $unit_cells($unit) $unit_flops($unit) \
    $unit_area($unit)]
  if { [info exists unit_failing($unit)] } {
    lassign $unit_worst($unit) slack start end
    append line [format " %8d %9.0f %9.1f  %s -> %s" $unit_failing($unit) \
      $unit_tns($unit) $slack $start $end]
  } else {
    append line [format " %8d %9.0f" 0 0]
  }
  puts $summary $line
}
puts $summary ""

# WORST PATHS
puts $summary "worst $path_limit setup paths (one per endpoint)"
puts $summary "slack_ps  start -> end"
set worst [find_timing_paths -path_delay max -sort_by_slack \
  -group_path_count $path_limit -endpoint_path_count 1]
foreach path $worst {
  puts $summary [format "%8.1f  %s -> %s" [get_property $path slack] \
    [pin_name [get_property $path startpoint]] [pin_name [get_property $path endpoint]]]
}
close $summary

# FULL PATH DETAIL
report_checks -path_delay max -group_path_count $path_limit \
  -endpoint_path_count 1 -fields {fanout capacitance slew} -digits 1 \
  > $out_dir/synth_paths.txt
report_checks -path_delay min -group_path_count 5 \
  -endpoint_path_count 1 -digits 1 > $out_dir/synth_hold.txt

# DATA PATHS WITHOUT THE RESET TREES
# Last, because the false path changes the constraints
set reset_copies [get_cells -quiet u_rst*]
if { [llength $reset_copies] == 0 } {
  puts "Error: no reset copies (u_rst) in the netlist"
  exit 1
}
set_false_path -from $reset_copies
set summary [open $out_dir/synth_timing.txt a]
puts $summary ""
puts $summary "without the paths from the [llength $reset_copies] reset copies"
puts $summary "setup WNS         [format %.1f [sta::worst_slack -max]] ps"
puts $summary "setup TNS         [format %.1f [sta::total_negative_slack -max]] ps"

# Endpoints by unit within 50 ps of failing, so the next path in line shows
set near [find_timing_paths -path_delay max -sort_by_slack \
  -group_path_count $endpoint_limit -endpoint_path_count 1 -slack_max 50]
array set near_count {}
array set near_worst {}
foreach path $near {
  set slack [get_property $path slack]
  set unit [unit_of [pin_name [get_property $path endpoint]]]
  if { ![info exists near_count($unit)] } {
    set near_count($unit) 0
    set near_worst($unit) [list $slack [pin_name [get_property $path startpoint]] \
      [pin_name [get_property $path endpoint]]]
  }
  incr near_count($unit)
}
puts $summary ""
puts $summary "unit       endpoints_below_50ps  worst_ps  worst_start -> worst_end"
foreach unit [lsort [array names near_count]] {
  lassign $near_worst($unit) slack start end
  puts $summary [format "%-10s %20d %9.1f  %s -> %s" $unit $near_count($unit) $slack $start $end]
}
close $summary
report_checks -path_delay max -group_path_count $path_limit \
  -endpoint_path_count 1 -fields {fanout capacitance slew} -digits 1 \
  > $out_dir/synth_paths_data.txt

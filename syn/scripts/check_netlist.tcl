# Latch and constant-flop check of the synthesized kh_nic netlist.

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report [open $::env(KH_REPORT_DIR)/netlist_check.txt w]
set block [ord::get_db_block]

# DRIVER OF A NET
# Returns the master name of the instance that drives the net, "port" for a
# block input and "none" for an undriven net.
proc driver_of { net } {
  if { $net == "NULL" } {
    return "none"
  }
  foreach bterm [$net getBTerms] {
    if { [$bterm getIoType] == "INPUT" } {
      return "port"
    }
  }
  foreach iterm [$net getITerms] {
    if { [$iterm isOutputSignal] } {
      return [[[$iterm getInst] getMaster] getName]
    }
  }
  return "none"
}

set latches {}
set constant_flops {}
set held_flops {}
set flops 0

foreach inst [$block getInsts] {
  set master_name [[$inst getMaster] getName]

  # Latches
  if { [string match "DHL*" $master_name] || [string match "DLL*" $master_name] } {
    lappend latches [$inst getName]
    continue
  }
  if { ![string match "DFF*" $master_name] } {
    continue
  }
  incr flops

  # Flops fed by a tie cell or by nothing
  set d_net [[$inst findITerm D] getNet]
  set driver [driver_of $d_net]
  if { [string match "TIE*" $driver] || $driver == "none" } {
    lappend constant_flops "[$inst getName] ($driver)"
    continue
  }

  # Flops that only feed back their own output
  # ASAP7 flops have only QN, so a held flop shows as QN through one inverter.
  set q_term [$inst findITerm QN]
  if { $q_term == "NULL" || [$q_term getNet] == "NULL" } {
    continue
  }
  set q_net [$q_term getNet]
  if { $q_net == $d_net } {
    lappend held_flops [$inst getName]
    continue
  }
  foreach iterm [$d_net getITerms] {
    if { [$iterm isOutputSignal] && [string match "INV*" [[[$iterm getInst] getMaster] getName]] } {
      set inverter_input [[[$iterm getInst] findITerm A] getNet]
      if { $inverter_input == $q_net } {
        lappend held_flops [$inst getName]
      }
    }
  }
}

puts $report "flops checked        $flops"
puts $report "latches              [llength $latches]"
puts $report "constant-driven flops [llength $constant_flops]"
puts $report "self-held flops      [llength $held_flops]"
foreach name $latches {
  puts $report "latch    $name"
}
foreach name $constant_flops {
  puts $report "constant $name"
}
foreach name $held_flops {
  puts $report "held     $name"
}
close $report

set failures [expr { [llength $latches] + [llength $constant_flops] + [llength $held_flops] }]
if { $failures > 0 } {
  puts "Error: netlist check found $failures latches or constant flops"
  exit 1
}
puts "Netlist check passed: $flops flops, no latch, no constant flop"

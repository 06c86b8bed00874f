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

# RESET STAGE
# In kh_nic the port i_rst_n drives the D pins of one reset copy per unit. A
# copy merged away by synthesis would leave one flop driving the reset trees
# of several units.
set reset_copies_expected 11
set reset_copies 0
set reset_loads 0
set reset_term [$block findBTerm i_rst_n]
if { $::env(DESIGN_NAME) == "kh_nic" && $reset_term != "NULL" } {
  foreach iterm [[$reset_term getNet] getITerms] {
    incr reset_loads
    set master_name [[[$iterm getInst] getMaster] getName]
    if { [string match "*DFF*" $master_name] && [[$iterm getMTerm] getName] == "D" } {
      incr reset_copies
    }
  }
} else {
  set reset_copies_expected 0
}

puts $report "flops checked        $flops"
puts $report "reset port loads     $reset_loads"
puts $report "reset copies         $reset_copies (expected $reset_copies_expected)"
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
if { $reset_copies != $reset_copies_expected } {
  puts "Error: $reset_copies reset copies on i_rst_n, expected $reset_copies_expected"
  exit 1
}
puts "Netlist check passed: $flops flops, no latch, no constant flop"

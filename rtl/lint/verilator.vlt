`verilator_config
// Package constants are shared by every unit, and not every build uses each one.
lint_off -rule UNUSEDPARAM -file "*/pkg/kh_pkg.sv"
// FIFOs built without ECC leave the ECC reports of kh_fifo_ram open.
lint_off -rule PINCONNECTEMPTY -file "*" -match "*empty reference: 'o_corrected'"
lint_off -rule PINCONNECTEMPTY -file "*" -match "*empty reference: 'o_lost'"
lint_off -rule PINCONNECTEMPTY -file "*" -match "*empty reference: 'o_lost_addr'"
// The reset port clears the reset stage at once and is the synchronous reset of the fabric
// RX capture flop, which must leave reset with the port.
lint_off -rule SYNCASYNCNET -file "*/kh_nic.sv" -match "*'i_rst_n'"

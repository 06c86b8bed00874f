# Timing constraints for kh_nic and its units (ASAP7 units, ps)

# CLOCK
set clock_period 2500
create_clock -name core_clock -period $clock_period [get_ports i_clk]

# PORT DELAYS
# The host, memory and fabric partners register their ports on the same
# clock. Max delays leave them a fifth of the period for clock-to-output and
# wire, and min delays stand for their fastest clock-to-output (inputs) and
# their hold time (outputs).
set input_delay_max  500
set input_delay_min  50
set output_delay_max 500
set output_delay_min -20

set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]

# The partners' flops hang on the same clock tree as ours, so port delays are
# taken from the clock at one of our own flops and follow the tree's insertion
# delay at each corner. Taken from the ideal clock edge instead, every input
# bit fails hold by the insertion delay after clock tree synthesis.
set reference_pin [lindex [all_registers -edge_triggered -clock_pins] 0]

set_input_delay -max $input_delay_max -clock core_clock -reference_pin $reference_pin $data_inputs
set_input_delay -min $input_delay_min -clock core_clock -reference_pin $reference_pin $data_inputs
set_output_delay -max $output_delay_max -clock core_clock -reference_pin $reference_pin [all_outputs]
set_output_delay -min $output_delay_min -clock core_clock -reference_pin $reference_pin [all_outputs]

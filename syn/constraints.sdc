# Calella-IOCB timing constraints

# Clock
set clock_period 2778
create_clock -name i_clk -period $clock_period [get_ports i_clk]

# Port budgets
# The AXI interconnect, the APB bridge, the home node and the memory path of the MMU's walk port
# launch from and capture into their own registers, and the SoC wiring between them and either block
# takes about a third of the period, so 30% of the period is given away at every input and output.
set input_delay_max [expr {0.30 * $clock_period}]
set output_delay_max [expr {0.30 * $clock_period}]

# The earliest input is the clock-to-output of a neighbouring register at the fast corner with no
# wire, and the receiving register of an output needs its hold time after the edge, so both minimum
# budgets are small and the hold checks after placement stay meaningful.
set input_delay_min 20
set output_delay_min -20

# Data ports
# Both tops name their clock i_clk and their reset i_rst_n, and every other port is a data port.
set clock_port [get_ports i_clk]
set reset_port [get_ports i_rst_n]
set data_inputs [delete_from_list [all_inputs] [list $clock_port $reset_port]]
set data_outputs [all_outputs]

set_input_delay -max $input_delay_max -clock i_clk $data_inputs
set_input_delay -min $input_delay_min -clock i_clk $data_inputs
set_output_delay -max $output_delay_max -clock i_clk $data_outputs
set_output_delay -min $output_delay_min -clock i_clk $data_outputs

# Reset
# The synchronous reset reaches every control register as one net that has no buffer tree before
# placement, so its paths are cut here and only data pins are timed. Placement builds that tree, and
# the layout takes the cut back before the clock tree (reset_timing.tcl), so every later step times
# the reset with the same input budget as the data ports.
set_input_delay -max $input_delay_max -clock i_clk $reset_port
set_input_delay -min $input_delay_min -clock i_clk $reset_port
set_false_path -from $reset_port

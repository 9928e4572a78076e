current_design $::env(DESIGN_NAME)

# CLOCK
set clk_period 1739
create_clock -name core_clock -period $clk_period [get_ports i_clk]

# IO BUDGET
set io_max [expr {0.3 * $clk_period}]
set io_min 20
set data_inputs [lsearch -all -inline -not -exact [all_inputs -no_clocks] [get_ports i_rst_n]]
set_input_delay -max $io_max -clock core_clock $data_inputs
set_input_delay -min $io_min -clock core_clock $data_inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min -clock core_clock [all_outputs]

# RESET
# The reset net stays unbuffered until placement builds its tree, so only data pins
# are timed before then and the reset port is a false path.
set_input_delay -max $io_max -clock core_clock [get_ports i_rst_n]
set_input_delay -min $io_min -clock core_clock [get_ports i_rst_n]
set_false_path -from [get_ports i_rst_n]

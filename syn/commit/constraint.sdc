current_design bv_commit

set clk_period 3000
set io_max 300
set io_min 0

create_clock -name clk_core -period $clk_period [get_ports clk]

set_input_delay -max $io_max -clock clk_core [all_inputs -no_clocks]
set_input_delay -min $io_min -clock clk_core [all_inputs -no_clocks]
set_output_delay -max $io_max -clock clk_core [all_outputs]
set_output_delay -min $io_min -clock clk_core [all_outputs]

# the reset is released through the top-level synchronizer and is buffered only at
# placement, so its recovery is timed in the layout run
set_false_path -from [get_ports rst_n]

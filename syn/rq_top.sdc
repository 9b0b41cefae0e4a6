# Timing constraints of Randers-IQ, the load-store unit and the fetch front end, ASAP7 slow corner (times in ps)
set clock_period 2500
set input_max 600
set input_min 30
set output_max 600
set output_min 30

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# port budgets
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

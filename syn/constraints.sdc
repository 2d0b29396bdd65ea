# Rockford-DSP timing constraints (ASAP7, picoseconds)

set clock_period 1870
set io_max 400
set io_min 20

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Separate minimum and maximum delays on every port but the clock
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $io_max -clock clk $inputs
set_input_delay -min $io_min -clock clk $inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

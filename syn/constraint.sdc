# Armadale-PBM timing constraints

# Units are picoseconds and femtofarads, from the ASAP7 libraries.
set clk_period 2500

# Clock
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# Port budgets
set input_delay_max [expr {0.30 * $clk_period}]
set input_delay_min 50
set output_delay_max [expr {0.30 * $clk_period}]
set output_delay_min 20

# Input delays
# These include rst_ni, which is released synchronously to clk_i.
set_input_delay -clock clk_i -max $input_delay_max [all_inputs -no_clocks]
set_input_delay -clock clk_i -min $input_delay_min [all_inputs -no_clocks]

# Output delays
set_output_delay -clock clk_i -max $output_delay_max [all_outputs]
set_output_delay -clock clk_i -min $output_delay_min [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# CLOCK
# 575 MHz
set clk_period 1739
create_clock -name clk -period $clk_period [get_ports clk]

# INPUTS
# Reset is timed like any other input here, because the flow buffers its tree
# before the first timing repair.
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max 520 $data_inputs
set_input_delay -clock clk -min 60 $data_inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# OUTPUTS
set_output_delay -clock clk -max 520 [all_outputs]
set_output_delay -clock clk -min 20 [all_outputs]
set_load 4 [all_outputs]

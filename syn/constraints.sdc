# Bluefish-MCD unit constraints (ASAP7 times in ps)

set clock_period 3051
set clock_port [get_ports clk]
create_clock -name clk -period $clock_period $clock_port

# Ports other than the clock
set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# Neighbouring units register their outputs, so a port sees a clock-to-output
# and the wire between units. The minimum stays below the fast-corner
# clock-to-output to keep hold checks meaningful.
set_input_delay -clock clk -max 600 $data_inputs
set_input_delay -clock clk -min 30 $data_inputs
set_output_delay -clock clk -max 600 $data_outputs
set_output_delay -clock clk -min 30 $data_outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 $data_outputs

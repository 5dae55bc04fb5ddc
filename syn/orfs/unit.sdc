# Unit timing at 80 MHz

# system clock
create_clock -name clk -period 12.5 [get_ports i_clk]
set_clock_uncertainty 0.25 [get_clocks clk]

# port delays
set data_inputs [all_inputs -no_clocks]
set_input_delay -max 3.0 -clock clk $data_inputs
set_input_delay -min 0.5 -clock clk $data_inputs
set_output_delay -max 3.0 -clock clk [all_outputs]
set_output_delay -min 0.0 -clock clk [all_outputs]

# port drive and load
set_driving_cell -lib_cell sg13g2_buf_2 -pin X $data_inputs
set_load 0.02 [all_outputs]

# Timing constraints of every layout run at 80 MHz

set clk_period 12.5
create_clock -name clk -period $clk_period [get_ports clk]

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# Input and output budgets
set_input_delay -max 2.5 -clock clk $data_inputs
set_input_delay -min 0.3 -clock clk $data_inputs
set_output_delay -max 2.5 -clock clk $data_outputs

# Outputs hold 0.2 ns past the edge, for the receiving flop's hold time and the skew
# between two units
set_output_delay -min -0.2 -clock clk $data_outputs

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.02 $data_outputs

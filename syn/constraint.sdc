set clk_period 2222
create_clock -name clk -period $clk_period [get_ports clk]

# io budget
# Inputs come from registers in the interconnect and outputs go to registers there, so each side
# gets 40 percent of the period and the remaining 60 percent is left to the block.
set io_max [expr {0.4 * $clk_period}]
set io_min [expr {0.05 * $clk_period}]
set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $io_min $data_inputs
set_output_delay -clock clk -max $io_max $data_outputs
set_output_delay -clock clk -min $io_min $data_outputs

# port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 $data_outputs

# reset
# rst_n comes straight from the last flop of the SoC's reset synchronizer on clk, so it arrives
# after that flop's clock-to-out (about 100 ps at the slow corner) and up to 100 ps of routing
# instead of the interconnect budget above. The AXI-Lite ready and valid outputs are gated by it,
# which makes this the budget of the reset-to-output paths.
set reset_max 200
set reset_min 40
set_input_delay -clock clk -max $reset_max [get_ports rst_n]
set_input_delay -clock clk -min $reset_min [get_ports rst_n]

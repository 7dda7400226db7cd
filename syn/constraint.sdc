set clk_period 2222
create_clock -name clk -period $clk_period [get_ports clk]

# clock insertion
# Every port is timed against a register in the SoC, whose clock arrives through a tree as deep as
# this block's own (320 ps at BC and 470 ps at WC for the 13-lane core). Those registers are
# modelled by virtual clocks with that latency, so that inputs are not launched at the ideal edge
# while the propagated clock reaches the capturing registers hundreds of picoseconds later.
# The latency is given as source latency because the flow propagates every clock after the clock
# tree, virtual ones included, and OpenSTA then drops network latency from a clock with no tree.
# Without it hold repair sees every input launched at the ideal edge.
set soc_tree_early 320
set soc_tree_late 470

# Launch on inputs uses the late latency for setup and the early one for hold, which is the tree
# at WC and at BC. Outputs are captured with the late latency, because the early one would move
# the setup capture 150 ps earlier at WC. Output hold at BC is then stricter than the SoC needs.
create_clock -name soc_launch -period $clk_period
create_clock -name soc_capture -period $clk_period
set_clock_latency -source -min $soc_tree_early [get_clocks soc_launch]
set_clock_latency -source -max $soc_tree_late [get_clocks soc_launch]
set_clock_latency -source $soc_tree_late [get_clocks soc_capture]

# The same latency on the ideal block clock keeps setup on every port at the budget below before
# the clock tree exists, and is replaced by the real tree once the clock is propagated. Hold from
# inputs is 150 ps pessimistic until then, which nothing in the flow repairs.
set_clock_latency $soc_tree_late [get_clocks clk]

# io budget
# Inputs come from registers in the interconnect and outputs go to registers there, so each side
# gets 40 percent of the period and the remaining 60 percent is left to the block.
set io_max [expr {0.4 * $clk_period}]
set io_min [expr {0.05 * $clk_period}]
set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

set_input_delay -clock soc_launch -max $io_max $data_inputs
set_input_delay -clock soc_launch -min $io_min $data_inputs
set_output_delay -clock soc_capture -max $io_max $data_outputs
set_output_delay -clock soc_capture -min $io_min $data_outputs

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
set_input_delay -clock soc_launch -max $reset_max [get_ports rst_n]
set_input_delay -clock soc_launch -min $reset_min [get_ports rst_n]

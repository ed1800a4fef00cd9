current_design $::env(DESIGN_NAME)

# 368.64 MHz, in picoseconds
set clk_period 2713
set clk_port [get_ports i_clk]
create_clock -name core_clock -period $clk_period $clk_port

# PORT DELAYS
# Neighbouring units sit on the same clock tree, so port delays refer to a
# virtual clock that carries a typical insertion delay of that tree (about
# 120 ps at the fast corner, 100 ps is used). Referred to the bare clock
# instead, an input that feeds a RAM macro directly shows the whole tree as
# a hold violation. The same figure stands in for the tree before clock tree
# synthesis, when the flow replaces it by the propagated latency.
set tree_latency 100
create_clock -name io_clock -period $clk_period
set_clock_latency -source $tree_latency [get_clocks io_clock]
set_clock_latency $tree_latency [get_clocks core_clock]

# Every port is registered on at least one side, so the neighbours get 40%
# of the period. The minimum delays give 50 ps of hold margin either way.
set inputs [delete_from_list [all_inputs] $clk_port]
set_input_delay -max [expr {$clk_period * 0.4}] -clock io_clock $inputs
set_input_delay -min 50 -clock io_clock $inputs
set_output_delay -max [expr {$clk_period * 0.4}] -clock io_clock [all_outputs]
set_output_delay -min -50 -clock io_clock [all_outputs]

current_design $::env(DESIGN_NAME)

# 368.64 MHz, in picoseconds
set clk_period 2712
set clk_port [get_ports i_clk]
create_clock -name core_clock -period $clk_period $clk_port

# TIMING REFERENCE
# The neighbouring units sit on the same clock tree, so port delays are taken
# from the clock arrival at one of our own flops (-reference_pin). After the
# tree is built that arrival is the propagated leaf latency at each corner,
# which is what a neighbour's flop sees. A fixed latency on a virtual clock
# cannot follow the corners, and a bare clock edge leaves a RAM macro that an
# input feeds directly (tbr_egr's i_llr) up to 177 ps short of hold. The flop
# is the first by name, so every stage and every rerun picks the same one.
set reference_pin {}
set flops {}
foreach cell [all_registers -edge_triggered -cells] {
  if { [string match DFF* [get_property $cell ref_name]] } {
    lappend flops [get_full_name $cell]
  }
}
if { [llength $flops] > 0 } {
  set reference_cell [lindex [lsort $flops] 0]
  set reference_pin [list -reference_pin [get_pins -of_objects [get_cells $reference_cell] \
                                              -filter "direction == input && is_clock"]]
}

# PORT DELAYS
# The neighbours get 40% of the period at every port. A path through the unit
# without a register, such as i_epoch to o_search in tbr_disp or i_epoch to
# o_load_ready in the engine, is left the remaining 20%. The minimum delays
# give 50 ps of hold margin either way.
set inputs [delete_from_list [all_inputs] $clk_port]
set_input_delay -max [expr {$clk_period * 0.4}] -clock core_clock {*}$reference_pin $inputs
set_input_delay -min 50 -clock core_clock {*}$reference_pin $inputs
set_output_delay -max [expr {$clk_period * 0.4}] -clock core_clock {*}$reference_pin [all_outputs]
set_output_delay -min -50 -clock core_clock {*}$reference_pin [all_outputs]

# PORT SHARES
# Maximum port delay as a share of the period. A unit port takes one half
# unless it is listed here, so that on every link the sender's output delay
# and the receiver's input delay add up to one period. A path from an input to
# an output without a register must be listed under through paths, or
# syn/sta.tcl fails the run.
set unit_default 0.5
set part_default 0.4
set port_shares {
  tbr_top {
    i_rst_n      0.10  "reset from the system's synchronizer flop"
    i_psel       0.30  "APB request, leaves 40% for the response"
    i_penable    0.30  "APB request, leaves 40% for the response"
    o_prdata     0.30  "APB response, read in the access cycle"
    o_pready     0.30  "APB response, read in the access cycle"
    o_pslverr    0.30  "APB response, read in the access cycle"
    i_m_tready   0.40  "sink ready, also gates the event counts"
  }
  tbr_cmd {
    i_rst_n      0.25  "after the top's reset tree"
    i_psel       0.30  "APB request, leaves 40% for the response"
    i_penable    0.30  "APB request, leaves 40% for the response"
    o_prdata     0.30  "APB response, read in the access cycle"
    o_pready     0.30  "APB response, read in the access cycle"
    o_pslverr    0.30  "APB response, read in the access cycle"
    i_desc_pop   0.30  "pop from ingress registers, reaches the read data"
    o_abort      0.75  "register output to five units"
    o_lat_drop   0.75  "register output to tbr_disp"
    i_events     0.60  "formed from the sink ready in tbr_egr"
    i_lat_take   0.60  "formed from the lattice ready of tbr_disp"
  }
  tbr_ing {
    i_rst_n      0.25  "after the top's reset tree"
    o_desc_pop   0.70  "reaches the APB read data in tbr_cmd"
    i_abort      0.25  "register output of tbr_cmd"
  }
  tbr_irc {
    i_rst_n      0.25  "after the top's reset tree"
  }
  tbr_qr {
    i_rst_n      0.25  "after the top's reset tree"
  }
  tbr_rot {
    i_rst_n      0.25  "after the top's reset tree"
    o_lat        0.70  "reaches the lattice ready in tbr_disp"
    i_lat_ready  0.60  "formed from the lattice record in tbr_disp"
  }
  tbr_disp {
    i_rst_n      0.25  "after the top's reset tree"
    i_abort      0.25  "register output of tbr_cmd"
    i_lat_drop   0.25  "register output of tbr_cmd"
    i_lat        0.30  "FIFO output of tbr_rot"
    o_lat_ready  0.40  "stale and full checks of the lattice record"
    i_load_ready 0.55  "engine ready after its stage-4 retire decision"
    o_load_valid 0.25  "engine pick from the load ready"
    i_bypass_ready 0.30  "arbiter grant of tbr_llr"
  }
  tbr_srch {
    i_rst_n      0.25  "after the top's reset tree"
    i_abort      0.25  "register output of tbr_cmd"
    o_load_ready 0.45  "passes through the engine pick of tbr_disp"
    i_load_valid 0.75  "engine pick of tbr_disp"
    i_search     0.60  "carrier select of tbr_disp"
  }
  tbr_llr {
    i_rst_n      0.25  "after the top's reset tree"
    i_abort      0.25  "register output of tbr_cmd"
    o_bypass_ready 0.70  "reaches the engine pick of tbr_disp"
  }
  tbr_egr {
    i_rst_n      0.25  "after the top's reset tree"
    i_abort      0.25  "register output of tbr_cmd"
    i_m_tready   0.40  "sink ready, also gates the event counts"
    o_events     0.40  "counted by tbr_cmd in the same cycle"
  }
}

# THROUGH PATHS
# Every input that reaches an output of a unit without a register
set through_paths {
  tbr_top {
    {i_psel i_penable}  {o_prdata o_pready o_pslverr}
    i_rst_n             {o_prdata o_pready o_pslverr o_irq o_s_tready o_m_tvalid}
  }
  tbr_cmd {
    {i_psel i_penable}  {o_prdata o_pready o_pslverr}
    i_desc_pop          o_prdata
    i_rst_n             {o_prdata o_pready o_pslverr o_irq}
  }
  tbr_ing {
    i_rst_n             o_s_tready
  }
  tbr_irc {
    i_rst_n             {o_grp_ready o_re_ready}
  }
  tbr_qr {
    i_rst_n             o_grp_ready
  }
  tbr_rot {
    i_rst_n             {o_qr_ready o_re_ready}
  }
  tbr_disp {
    {i_lat_drop i_lat}  o_lat_ready
    {i_load_ready i_bypass_ready} o_load_valid
    i_rst_n             o_lat_ready
  }
  tbr_srch {
    i_rst_n             {o_load_ready o_result_valid}
  }
  tbr_llr {
  }
  tbr_egr {
    i_abort             o_abort_done
    i_m_tready          o_events
    i_rst_n             {o_llr_ready o_m_tvalid}
  }
}

# syn/sta.tcl reads the tables alone
if { [info exists tbr_tables_only] } {
  return
}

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
# The parts of split units and tbr_list keep 40% on every port. Their budgets
# do not add up, and the paths between them are timed by their unit's own
# synthesis.
set design $::env(DESIGN_NAME)
if { [dict exists $port_shares $design] } {
  set default_share $unit_default
  set shares [dict get $port_shares $design]
} else {
  set default_share $part_default
  set shares {}
}
set inputs [delete_from_list [all_inputs] $clk_port]
set_input_delay -max [expr {$clk_period * $default_share}] -clock core_clock {*}$reference_pin $inputs
set_input_delay -min 50 -clock core_clock {*}$reference_pin $inputs
set_output_delay -max [expr {$clk_period * $default_share}] -clock core_clock {*}$reference_pin [all_outputs]
set_output_delay -min -50 -clock core_clock {*}$reference_pin [all_outputs]

foreach {name share reason} $shares {
  set ports [get_ports -quiet $name]
  if { [llength $ports] == 0 } {
    error "no port $name on $design for its share"
  }
  if { [string match i_* $name] } {
    set_input_delay -max [expr {$clk_period * $share}] -clock core_clock {*}$reference_pin $ports
  } else {
    set_output_delay -max [expr {$clk_period * $share}] -clock core_clock {*}$reference_pin $ports
  }
}

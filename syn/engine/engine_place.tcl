set out $::env(OUT)
set platform $::env(FLOW_HOME)/platforms/asap7
set_thread_count 3

read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach lib [glob $out/lib/*.lib] {
  read_liberty $lib
}
read_verilog $out/tbr_srch_netlist.v
link_design tbr_srch

# 368.64 MHz, in picoseconds
create_clock -name clk -period 2712 [get_ports i_clk]
set inputs [lsearch -all -inline -not [all_inputs] [get_ports i_clk]]
set_input_delay 0 -clock clk $inputs
set_output_delay 0 -clock clk [all_outputs]
set_max_fanout 16 [current_design]

# FLOORPLAN AND PLACEMENT
# The buffers from synthesis are removed, because repair_design rebuilds the trees after placement.
initialize_floorplan -utilization 40 -aspect_ratio 1 -core_space 2 -site asap7sc7p5t
source $platform/openRoad/make_tracks.tcl
source $platform/setRC.tcl
remove_buffers
place_pins -hor_layers M4 -ver_layers M5
global_placement -density 0.5 -skip_io

# REPAIR
estimate_parasitics -placement
repair_design
# Buffer removal is skipped, because its slew estimate crashes this OpenROAD build.
repair_timing -setup -max_passes 2 -skip_buffer_removal
estimate_parasitics -placement

# REPORTS
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -format full -digits 1 -group_path_count 1
report_worst_slack -max -digits 1
report_tns -digits 1

# Failing registers by name, worst first, and their count per register
set count 0
array set per_register {}
foreach path [find_timing_paths -path_delay max -group_path_count 1000 -endpoint_path_count 1 \
                -slack_max 0] {
  set pin [get_property $path endpoint]
  if {[catch {get_cells -of_objects $pin} cell] || $cell eq ""} {
    set net [get_full_name $pin]
  } else {
    set net [get_full_name [get_nets -of_objects [get_pins -of_objects $cell -filter "direction == output"]]]
  }
  if {$count < 20} {
    puts [format "%8.1f %s" [get_property $path slack] $net]
  }
  regsub {\[[0-9]+\]$} $net {} register
  incr per_register($register)
  incr count
}
foreach register [lsort [array names per_register]] {
  puts [format "%6d %s" $per_register($register) $register]
}
puts "failing endpoints: $count"

write_db $out/tbr_srch_placed.odb

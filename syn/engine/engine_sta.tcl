set out $::env(OUT)
foreach lib [glob $out/lib/*.lib] {
  read_liberty $lib
}
read_verilog $out/tbr_srch_netlist.v
link_design tbr_srch

# 368.64 MHz, in picoseconds
create_clock -name clk -period 2713 [get_ports i_clk]
set inputs [lsearch -all -inline -not [all_inputs] [get_ports i_clk]]
set_input_delay 0 -clock clk $inputs
set_output_delay 0 -clock clk [all_outputs]

report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -format full -digits 1 -group_path_count 1
report_checks -path_delay max -format end -group_path_count 10
report_tns
report_wns

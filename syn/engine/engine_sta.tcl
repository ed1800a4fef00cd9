set out $::env(OUT)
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

report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -format full -digits 1 -group_path_count 1
report_checks -path_delay max -format end -group_path_count 10
report_tns
report_wns

# FLOPS BY PART
# A flop is named by the net on its output. Where a register feeds a wire of another name
# unchanged, the netlist may carry the alias instead, so the aliases are listed with the part.
set parts {
  {list_a      {^(a1|a2|head_a|u_list\.o_s1_head_a|u_list\.g_ab\[0\]\.(s1_r|in1))$}}
  {list_b      {^(b1|b2|head_b|u_list\.o_s1_head_b|u_list\.g_ab\[1\]\.(s1_r|in1))$}}
  {list_e      {^(e1|e2|head_e|u_list\.(o_s1_head_e|s1_e_.*|e_full|e_new|e_cand|e_leaf))$}}
  {leaf_list   {^u_list\.s1_leaf_r$}}
  {merge_ab    {^u_list\.(g_ab\[[01]\]\.(s[234]_r|in[234]|g_lvl4\..*)|s[234]_drop_r|s[234]_clear_r)$}}
  {merge_leaf  {^(list_worst|list_no_leaf|u_list\.(s[234]_leaf_r|s4_worst_.*|o_s4_.*))$}}
  {job_thread  {^job_r$}}
  {job_next    {^job_next_r$}}
  {job_pending {^(pend_r|pend_valid_r)$}}
  {job_stage4  {^(job4_tag_r|job4_cap_r)$}}
  {result_buf  {^(buf_r|buf_resv_r|buf_filled_r|buf_wr_r|buf_rd_r)$}}
  {expansion   {^(u_expand\.|node4|child|other2_r|least3_r|least4_r)}}
  {context     {^ctl}}
}
array set flops {}
array set unmatched {}
set total 0
foreach cell [all_registers -cells] {
  set pin [get_pins -of_objects $cell -filter "direction == output"]
  set name [string map {\\ {}} [get_full_name [get_nets -of_objects $pin]]]
  regsub {\[[0-9]+\]$} $name {} base
  set part other
  foreach entry $parts {
    if {[regexp [lindex $entry 1] $base]} {
      set part [lindex $entry 0]
      break
    }
  }
  incr flops($part)
  if {$part eq "other"} {
    incr unmatched($base)
  }
  incr total
}
foreach entry $parts {
  set part [lindex $entry 0]
  puts [format "flops %-12s %6d" $part [expr {[info exists flops($part)] ? $flops($part) : 0}]]
}
puts [format "flops %-12s %6d" other [expr {[info exists flops(other)] ? $flops(other) : 0}]]
puts [format "flops %-12s %6d" total $total]
foreach base [lsort [array names unmatched]] {
  puts [format "flops other: %6d %s" $unmatched($base) $base]
}

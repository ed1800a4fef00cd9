source $::env(SCRIPTS_DIR)/load.tcl

set stage $::env(TBR_STAGE)
set summary_file $::env(TBR_SUMMARY)
set failures {}
set lines {}

proc record { key value } {
  global lines
  lappend lines "$key $value"
}

proc port_name { object } {
  regsub {\[[0-9]+\]$} [get_full_name $object] {} name
  return $name
}

# THROUGH PATHS
# Every input that reaches an output without a register must be a path that
# the port shares of syn/constraint.sdc budget. This runs before the reset
# paths are cut, and only on designs with a table there.
proc check_through_paths {} {
  global failures
  set tbr_tables_only 1
  source $::env(SDC_FILE)
  set design $::env(DESIGN_NAME)
  if { ![dict exists $through_paths $design] } {
    return
  }
  set listed {}
  foreach {inputs outputs} [dict get $through_paths $design] {
    foreach input $inputs {
      foreach output $outputs {
        lappend listed "$input $output"
      }
    }
  }

  set buses [dict create]
  foreach port [all_inputs] {
    if { [port_name $port] != "i_clk" } {
      dict lappend buses [port_name $port] $port
    }
  }
  set outputs [all_outputs]
  set found {}
  foreach bus [lsort [dict keys $buses]] {
    set paths [find_timing_paths -from [dict get $buses $bus] -to $outputs -path_delay max \
                 -group_path_count [llength $outputs] -endpoint_path_count 1]
    foreach path $paths {
      set pair "$bus [port_name [get_property $path endpoint]]"
      if { [lsearch -exact $found $pair] < 0 } {
        lappend found $pair
      }
    }
  }
  foreach pair [lsort $found] {
    record through $pair
    if { [lsearch -exact $listed $pair] < 0 } {
      lappend failures "through path [join $pair { to }] without a budget"
    }
  }
  foreach pair [lsort $listed] {
    if { [lsearch -exact $found $pair] < 0 } {
      record through_unused $pair
    }
  }
}

if { $stage == "synth" } {
  if { [env_var_exists_and_non_empty TBR_NETLIST] } {
    load_design $::env(TBR_NETLIST) 1_2_yosys.sdc
  } else {
    load_design 1_synth.odb 1_synth.sdc
  }
  check_through_paths

  # The reset net has no buffer tree before placement, so its slew would
  # swamp every path. Reset timing is signed off after routing instead.
  set_false_path -from [get_ports i_rst_n]
} elseif { $stage == "route" } {
  load_design 5_route.odb 5_route.sdc
  check_through_paths
  set_propagated_clock [all_clocks]
  define_process_corner -ext_model_index 0 X
  extract_parasitics -ext_model_file $::env(RCX_RULES)

  # The extracted network reaches the timer only through a SPEF, as in the
  # flow's final report. Without it every net is timed with no wire at all.
  set spef_file $::env(RESULTS_DIR)/5_route_sta.spef
  write_spef $spef_file
  read_spef $spef_file
  sta::redirect_string_begin
  report_parasitic_annotation -report_unannotated
  set annotation [sta::redirect_string_end]

  # A driver that reaches no load, such as a dummy load of the clock tree,
  # has no wire to extract and is counted apart.
  set unannotated [dict create whole 0 partial 0 unloaded 0]
  set kind {}
  set counts_found 0
  foreach line [split $annotation "\n"] {
    if { [regexp {^Found \d+ unannotated drivers} $line] } {
      set kind whole
      incr counts_found
    } elseif { [regexp {^Found \d+ partially unannotated drivers} $line] } {
      set kind partial
      incr counts_found
    } elseif { $kind != {} && [string trim $line] != {} } {
      set name [string trim $line]
      set pin [get_pins -quiet $name]
      if { $pin != {} } {
        set net [get_nets -quiet -of_objects $pin]
      } elseif { [get_ports -quiet $name] != {} } {
        set net [get_nets -quiet $name]
      } else {
        error "unknown driver $name in the parasitic annotation report"
      }
      set loads {}
      if { $net != {} } {
        set loads [concat [get_pins -quiet -of_objects $net -filter "direction == input"] \
                     [get_ports -quiet -of_objects $net -filter "direction == output"]]
      }
      dict incr unannotated [expr {[llength $loads] == 0 ? "unloaded" : $kind}]
    }
  }
  if { $counts_found != 2 } {
    error "the parasitic annotation report has no driver counts"
  }
} else {
  error "unknown stage $stage"
}

set block [ord::get_db_block]

if { $stage == "route" } {
  set whole [dict get $unannotated whole]
  set partial [dict get $unannotated partial]
  record unannotated_drivers $whole
  record partially_unannotated_drivers $partial
  record unloaded_drivers [dict get $unannotated unloaded]
  if { $whole != 0 || $partial != 0 } {
    lappend failures "drivers without extracted parasitics"
  }
}

# BLOCKS
# A block that enters as an abstract view brings the figures of its own run.
set block_figures [dict create]
foreach entry [env_var_or_empty TBR_BLOCK_SUMMARIES] {
  lassign [split $entry =] name file
  set handle [open $file]
  set figures [dict create]
  foreach line [split [read $handle] "\n"] {
    if { [regexp {^(\S+) (.*)$} $line -> key value] } {
      dict set figures $key $value
    }
  }
  close $handle
  dict set block_figures $name $figures
  if { ![dict exists $figures result] } {
    lappend failures "no verdict for block $name"
  } elseif { [dict get $figures result] != "PASS" } {
    lappend failures "block $name fails its own check"
  }
}

# CELLS, FLOPS AND MACROS
set cells 0
set macros {}
set block_insts [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [dict exists $block_figures [$master getName]] } {
    dict lappend block_insts [$master getName] [$inst getName]
  } elseif { [string match fakeregfile* [$master getName]] } {
    lappend macros [$inst getName]
  } elseif { [$master getType] == "CORE" || [string match CORE_TIE* [$master getType]] } {
    incr cells
  }
}
set flops [llength [all_registers -edge_triggered -cells]]
set latches [llength [all_registers -level_sensitive -cells]]
set macro_count [llength $macros]
dict for {name insts} $block_insts {
  set figures [dict get $block_figures $name]
  set count [llength $insts]
  record "block_instances $name" $count
  incr cells [expr {$count * [dict get $figures cells]}]
  incr flops [expr {$count * [dict get $figures flops]}]
  incr latches [expr {$count * [dict get $figures latches]}]
  incr macro_count [expr {$count * [dict get $figures macros]}]
}
record cells $cells
record flops $flops
record latches $latches
record macros $macro_count
if { $latches != 0 } {
  lappend failures "$latches latches"
}

foreach owner [env_var_or_empty TBR_MACRO_OWNERS] {
  set count 0
  foreach name $macros {
    if { [string match "${owner}*" $name] } {
      incr count
    }
  }
  record "macros_in $owner" $count
  if { $count == 0 } {
    lappend failures "no fakeregfile macro under $owner"
  }
}

# TIMING PER CORNER
# Hold is repaired after clock tree synthesis, so before placement it is
# reported but not judged.
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set ends [find_timing_paths -corner $corner -path_delay $delay \
                -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
    if { [llength $ends] == 0 } {
      error "no $check path timed at corner $corner"
    }
    set worst [lindex $ends 0]
    set slack [get_property $worst slack]
    record "${check}_slack $corner" [format %.1f $slack]
    record "${check}_from $corner" [get_full_name [get_property $worst startpoint]]
    record "${check}_to $corner" [get_full_name [get_property $worst endpoint]]
    if { $slack < 0 && ($check == "setup" || $stage == "route") } {
      lappend failures "negative $check slack at $corner"
    }
  }
}
# Register to register alone, which the port budgets do not touch
foreach corner $::env(CORNERS) {
  set ends [find_timing_paths -corner $corner -path_delay max -group_path_count 1 \
              -endpoint_path_count 1 -sort_by_slack \
              -from [all_registers -clock_pins] -to [all_registers -data_pins]]
  if { [llength $ends] == 0 } {
    error "no register to register path timed at corner $corner"
  }
  set worst [lindex $ends 0]
  record "internal_setup_slack $corner" [format %.1f [get_property $worst slack]]
  record "internal_setup_from $corner" [get_full_name [get_property $worst startpoint]]
  record "internal_setup_to $corner" [get_full_name [get_property $worst endpoint]]
}

# WORST PATH PER PART
# Register pins are grouped by the first instance in their name, with indices
# dropped, so the sixteen engines share one group. Registers of the top
# module itself form a group of their own.
proc group_by_part { pins } {
  global block_names
  set groups [dict create]
  foreach pin $pins {
    set name [get_full_name $pin]
    set name [string range $name 0 [expr {[string last / $name] - 1}]]
    set slash [string first / $name]
    if { $slash < 0 && [lsearch -exact $block_names $name] >= 0 } {
      regsub -all {\[[0-9]+\]} $name {} part
    } elseif { $slash < 0 } {
      set part $::env(DESIGN_NAME)
    } else {
      regsub -all {\[[0-9]+\]} [string range $name 0 [expr {$slash - 1}]] {} part
    }
    dict lappend groups $part $pin
  }
  return $groups
}

proc record_worst { kind label args } {
  foreach corner $::env(CORNERS) {
    foreach {check delay} {setup max hold min} {
      set ends [find_timing_paths -corner $corner -path_delay $delay -group_path_count 1 \
                  -endpoint_path_count 1 -sort_by_slack {*}$args]
      if { [llength $ends] == 0 } {
        return 0
      }
      set worst [lindex $ends 0]
      record "${kind}_${check}_slack $label $corner" [format %.1f [get_property $worst slack]]
      record "${kind}_${check}_from $label $corner" [get_full_name [get_property $worst startpoint]]
      record "${kind}_${check}_to $label $corner" [get_full_name [get_property $worst endpoint]]
    }
  }
  return 1
}

# The pins of a block instance stand for its registers. The database gives
# the instance names escaped (g_engine\[0\].u_srch), the pins plain.
set block_names [lmap name [concat {*}[dict values $block_insts]] {string map {\\ ""} $name}]
set block_starts {}
set block_ends {}
dict for {name insts} $block_insts {
  foreach inst $insts {
    foreach pin [get_pins -of_objects [get_cells $inst]] {
      if { [get_property $pin direction] != "input" } {
        continue
      } elseif { [get_property $pin is_clock] } {
        lappend block_starts $pin
      } else {
        lappend block_ends $pin
      }
    }
  }
}

set part_ends [group_by_part [concat [all_registers -data_pins] $block_ends]]
foreach part [lsort [dict keys $part_ends]] {
  record_worst part $part -to [dict get $part_ends $part]
}

# PATHS BETWEEN UNITS
# Each link names a sending and a receiving part. A link without registers on
# either side, or without a timed path, fails the run.
if { [llength [env_var_or_empty TBR_LINKS]] > 0 } {
  set part_starts [group_by_part [concat [all_registers -clock_pins] $block_starts]]
}
foreach link [env_var_or_empty TBR_LINKS] {
  lassign [split $link :] from to
  if { ![dict exists $part_starts $from] || ![dict exists $part_ends $to] } {
    lappend failures "no registers for link $link"
  } elseif { ![record_worst link $link -from [dict get $part_starts $from] \
                 -to [dict get $part_ends $to]] } {
    lappend failures "no path for link $link"
  }
}

report_checks -corner WC -path_delay max -format full_clock_expanded \
  -fields {fanout cap slew} -digits 1
report_checks -corner BC -path_delay min -format full_clock_expanded -digits 1

# ROUTING
if { $stage == "route" } {
  set unrouted 0
  foreach net [$block getNets] {
    if { [$net getSigType] != "SIGNAL" } {
      continue
    }
    if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
      continue
    }
    if { [$net getWire] == "NULL" } {
      incr unrouted
    }
  }
  record unrouted_nets $unrouted
  if { $unrouted != 0 } {
    lappend failures "$unrouted unrouted nets"
  }

  # The router writes one "violation type" entry per marker.
  set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
  set drc_count 0
  set handle [open $drc_file]
  foreach line [split [read $handle] "\n"] {
    if { [string match "*violation type*" $line] } {
      incr drc_count
    }
  }
  close $handle
  record drc_violations $drc_count
  if { $drc_count != 0 } {
    lappend failures "$drc_count router DRC violations"
  }
}

# VERDICT
if { [llength $failures] == 0 } {
  record result PASS
} else {
  record result "FAIL: [join $failures {, }]"
}
set handle [open $summary_file w]
puts $handle [join $lines "\n"]
close $handle
puts [join $lines "\n"]

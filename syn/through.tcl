set unit $::env(TBR_UNIT)
set build $::env(TBR_BUILD)
set out_file $::env(TBR_THROUGH)
set scratch $out_file.tmp

# READ AND CUT
yosys read_slang --top $unit -f rtl/tbr_$build.f
yosys hierarchy -top $unit
yosys proc
yosys flatten
yosys delete t:\$*dff* t:\$ff
yosys select -assert-none t:\$*dff* t:\$ff t:\$*latch*
yosys opt_clean -purge

# BIT-LEVEL CONES
yosys techmap
yosys opt -fast
yosys opt_clean -purge
yosys splitnets

# PATHS PER OUTPUT
yosys tee -q -o $scratch select -list o:*
set handle [open $scratch]
set outputs [lmap line [split [string trim [read $handle]] "\n"] {lindex [split $line /] 1}]
close $handle
set lines {}
foreach output [lsort $outputs] {
  yosys tee -q -o $scratch select -list o:$output %ci* i:* %i
  set handle [open $scratch]
  foreach line [split [string trim [read $handle]] "\n"] {
    if { $line != "" } {
      lappend lines "$unit $build [lindex [split $line /] 1] $output"
    }
  }
  close $handle
}
file delete $scratch
set handle [open $out_file w]
puts -nonewline $handle [join $lines "\n"]
if { [llength $lines] > 0 } {
  puts $handle ""
}
close $handle

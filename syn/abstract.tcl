source [file join [file dirname [info script]] sta.tcl]

# OUTLINE
# The model must describe the synthesized netlist, so nothing is repaired or
# moved. The floorplan and the pins only give the abstract view its outline.
# A routed unit has its own.
if { $::env(TBR_STAGE) == "synth" } {
  initialize_floorplan -utilization $::env(CORE_UTILIZATION) -aspect_ratio 1 \
    -core_space 2 -site $::env(PLACE_SITE)
  source $::env(MAKE_TRACKS)
  place_pins -hor_layers $::env(IO_PLACER_H) -ver_layers $::env(IO_PLACER_V)
}

# MODELS
# The top carries its own clock latency, so the model carries none. A routed
# model keeps the latency of the unit's own clock tree, with the extracted
# parasitics that syn/sta.tcl read back.
if { $::env(TBR_STAGE) == "synth" } {
  set_clock_latency 0 [all_clocks]
}
set_clock_latency -source 0 [all_clocks]
foreach corner $::env(CORNERS) {
  write_timing_model -scene $corner -library_name $::env(DESIGN_NAME)_$corner \
    $::env(TBR_ABSTRACT_DIR)/$::env(DESIGN_NAME)_$corner.lib
}
write_abstract_lef -bloat_occupied_layers $::env(TBR_ABSTRACT_DIR)/$::env(DESIGN_NAME).lef

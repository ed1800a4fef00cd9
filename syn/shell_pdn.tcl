source $::env(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl

# RAM MACROS
# The platform's block grid joins every macro at M5 to M6, but the fakeregfile
# macros have their supply pins on M4. They are joined to the M5 stripes as
# well, as the platform's flat grid does, so that they are powered.
add_pdn_connect -grid {ElementGrid} -layers {M4 M5}

yosys -import
set out $::env(OUT)
set seq_lib $out/lib/SEQ_RVT_SS_nldm_220123.lib
set comb_libs [glob $out/lib/{AO,OA,SIMPLE,INVBUF}*.lib]
set dont_use {-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*}

read_slang -D SYNTHESIS --top tbr_srch rtl/tbr_pkg.sv rtl/tbr_srch_pkg.sv rtl/tbr_list_level.sv rtl/tbr_list.sv \
  rtl/tbr_srch_expand.sv rtl/tbr_srch.sv
hierarchy -top tbr_srch
synth -top tbr_srch -flatten -noabc

# SEQUENTIAL AND COMBINATIONAL MAPPING
dfflibmap -liberty $seq_lib {*}$dont_use

# ABC fails when it is handed the sequential library as well.
set abc_libs {}
foreach lib $comb_libs {
  lappend abc_libs -liberty $lib
}
# Without buffering, the fanout of the list selects alone would swamp the timing.
abc -D 2712 -script syn/engine/abc.script {*}$abc_libs {*}$dont_use
opt_clean -purge
hilomap -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
setundef -zero
stat {*}$abc_libs -liberty $seq_lib
write_verilog -noattr $out/tbr_srch_netlist.v

#!/bin/sh
set -e
out=$(realpath "$1")
here=$(dirname "$(realpath "$0")")
root=$(realpath "$here/../..")
lib_dir="$FLOW_HOME/platforms/asap7/lib/NLDM"

# Slow-corner RVT libraries, unpacked into the build folder
mkdir -p "$out/lib"
for name in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120; do
  zcat "$lib_dir/asap7sc7p5t_$name.lib.gz" > "$out/lib/$name.lib"
done
cp "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" "$out/lib/SEQ_RVT_SS_nldm_220123.lib"

cd "$root"
TMPDIR=/tmp OUT="$out" yosys -q -l "$out/yosys.log" -c "$here/engine.tcl"
OUT="$out" sta -no_init -exit "$here/engine_sta.tcl" > "$out/timing.rpt"
cat "$out/timing.rpt"

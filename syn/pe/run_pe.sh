#!/bin/sh
# Synthesize and time one PE at 480 MHz on the ASAP7 slow corner.
# Usage: syn/pe/run_pe.sh <top> <build folder> <source files...>, from the repository root.
set -eu

top=$1
out=$2
shift 2

: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts}"
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
mkdir -p "$out/lib"

# The slow-corner RVT libraries, unpacked once
libs=""
for group in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120; do
  lib=$out/lib/asap7sc7p5t_$group.lib
  if [ ! -s "$lib" ]; then
    zcat "$lib_dir/asap7sc7p5t_$group.lib.gz" > "$lib.part"
    mv "$lib.part" "$lib"
  fi
  libs="$libs $lib"
done
seq_lib=$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
libs="$libs $seq_lib"

# abc maps for a delay 10% under the period to leave room for placement and wires
PE_TOP=$top PE_OUT=$out PE_LIBS=$libs PE_SEQ_LIB=$seq_lib PE_PERIOD_PS=2083 PE_ABC_PS=1875 PE_FILES="$*" \
  yosys -q -l "$out/$top.yosys.log" -c syn/pe/synth.tcl

PE_TOP=$top PE_OUT=$out PE_LIBS=$libs PE_PERIOD_PS=2083 \
  sta -no_init -no_splash -exit syn/pe/timing.tcl > "$out/$top.timing.txt"

slack=$(sed -n 's/^worst slack max //p' "$out/$top.timing.txt")
if [ -z "$slack" ]; then
  echo "$top: no worst slack in $out/$top.timing.txt" >&2
  exit 1
fi
echo "$top: worst setup slack $slack ps at 2083 ps"
case $slack in
  -*) echo "$top: setup violated, see $out/$top.timing.txt" >&2; exit 1 ;;
esac

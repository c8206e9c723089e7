#!/bin/sh
# Unit synthesis of rzf_exp2 with Yosys and timing with OpenSTA at the ASAP7
# slow corner (RVT, SS). Usage: syn/exp2/run.sh [output folder]
set -eu

root=$(cd "$(dirname "$0")/../.." && pwd)
out=${1:-$root/build/softmax/syn_exp2}
libs=$FLOW_HOME/platforms/asap7/lib/NLDM
mkdir -p "$out/lib"

# Slow-corner libraries, unpacked once under short names: yosys-abc fails
# (status B) when the library paths it is given grow long
for name in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
  SIMPLE_RVT_SS_nldm_211120; do
  short=${name%%_*}
  [ -f "$out/lib/$short.lib" ] || gunzip -c "$libs/asap7sc7p5t_$name.lib.gz" >"$out/lib/$short.lib"
done
cp -f "$libs/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" "$out/lib/SEQ.lib"

# Yosys runs inside the output folder, so that it names the libraries briefly
cd "$out"
ROOT=$root KOGGE_STONE=$FLOW_HOME/platforms/common/lcu_kogge_stone.v \
  yosys -q -l yosys.log -c "$root/syn/exp2/synth.tcl"
sta -no_init -exit "$root/syn/exp2/timing.tcl" | tee timing.rpt

#!/bin/sh
# Whole-design synthesis of rzf_top and timing at 480 MHz on the ASAP7 slow
# corner. Usage: syn/top/run.sh <build folder> [first step], from the
# repository root. A first step of split times a netlist.v that an earlier
# run left in the build folder. SYN_TOP names another top, such as a unit.
set -eu

root=$(cd "$(dirname "$0")/../.." && pwd)
out=${1:?usage: syn/top/run.sh <build folder> [elab|split]}
first=${2:-elab}
case $first in
  elab | split) ;;
  *)
    echo "synth FAILED: first step must be elab or split" >&2
    exit 1
    ;;
esac

if [ -z "${FLOW_HOME:-}" ] || [ ! -d "$FLOW_HOME/platforms/asap7/lib/NLDM" ]; then
  echo "synth FAILED: FLOW_HOME must point to OpenROAD-flow-scripts with the asap7 platform" >&2
  exit 1
fi
for tool in yosys sta python3 /usr/bin/time; do
  command -v "$tool" >/dev/null 2>&1 || { echo "synth FAILED: $tool not found" >&2; exit 1; }
done

platform=$FLOW_HOME/platforms/asap7
macros="fakeram7_256x256 fakeram7_256x32"
mkdir -p "$out/lib"
out=$(cd "$out" && pwd)
if [ "$first" = elab ]; then
  rm -f "$out"/*.time "$out"/elab.il "$out"/dedup.il "$out"/elab_stat.txt "$out"/dedup_stat.txt "$out"/premap.il "$out"/netlist.v \
    "$out"/stat.txt "$out"/stat.json
fi
rm -f "$out"/split.time "$out"/sta.time "$out"/timing.txt "$out"/synth_report.txt
rm -rf "$out"/modules "$out"/sta

# Slow-corner RVT libraries under short names, because yosys-abc fails when
# its library paths grow long
for name in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
  SIMPLE_RVT_SS_nldm_211120; do
  short=${name%%_*}
  if [ ! -s "$out/lib/$short.lib" ]; then
    gunzip -c "$platform/lib/NLDM/asap7sc7p5t_$name.lib.gz" >"$out/lib/$short.lib.part"
    mv "$out/lib/$short.lib.part" "$out/lib/$short.lib"
  fi
done
cp -f "$platform/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" "$out/lib/SEQ.lib"
models=""
for macro in $macros; do
  cp -f "$platform/lib/NLDM/$macro.lib" "$out/lib/$macro.lib"
  models="$models $platform/verilog/$macro.sv"
done

# Every step is measured for wall time and peak memory
step() {
  name=$1
  shift
  echo "synth: $name started $(date -u +%H:%M:%S)"
  if ! /usr/bin/time -v -o "$out/$name.time" "$@" >"$out/$name.out" 2>&1; then
    echo "synth FAILED: $name, see $out/$name.out" >&2
    tail -20 "$out/$name.out" >&2
    exit 1
  fi
}

cd "$out"
top=${SYN_TOP:-rzf_top}
export SYN_ROOT=$root SYN_TOP=$top SYN_MACRO_MODELS="$models" SYN_PATHS=20 SYN_PERIOD=2083 SYN_PORT_BUDGET=0.3 TMPDIR=/tmp
if [ "$first" = elab ]; then
  step elab yosys -q -l elab.log -c "$root/syn/top/elab.tcl"
  step dedup python3 "$root/syn/top/dedup.py" elab.il dedup.il --summary dedup.txt
  step synth yosys -q -l synth.log -c "$root/syn/top/synth.tcl"
fi
step split python3 "$root/syn/top/split.py" netlist.v modules --top "$top"
step sta "$root/syn/top/sta.sh"

python3 "$root/syn/top/report.py" --build "$out" --top "$top" --seq-lib lib/SEQ.lib --macros $macros \
  --paths 20 --period 2083 --port-budget 0.3 --output synth_report.txt
cat synth_report.txt

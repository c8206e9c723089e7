#!/bin/sh
# Verilator memory of the score PE's netlist placed <count> times as a hierarchical block
# Usage: syn/gate/pe_count.sh <build folder> <count>, from the repository root, after make gate
# has prepared build/gate/rzf_score_pe/rzf_score_pe_gate.v (or GATE_NETLIST names another).
set -eu

out=$1/n$2
count=$2
netlist=${GATE_NETLIST:-build/gate/rzf_score_pe/rzf_score_pe_gate.v}
test -f "$netlist" || { echo "pe-count FAILED: no $netlist"; exit 1; }
cells=$(python3 -c "
import pathlib, sys
sys.path.insert(0, 'syn/gate')
import gate
print(' '.join(gate.verilator_cells(gate.cell_models(), [pathlib.Path('$netlist')])))")
rm -rf "$out"
mkdir -p "$out"
printf '`verilator_config\nhier_block -module "rzf_score_pe"\n' > "$out/hier.vlt"

# Peak memory of the whole build and of the run, from /usr/bin/time
/usr/bin/time -v -o "$out/build.time" verilator --build-jobs "${RZF_BUILD_JOBS:-2}" --binary --timing --assert \
  --x-initial unique --timescale 1ns/1ps --Mdir "$out/obj" --top-module pe_count_tb \
  --output-groups 24 --output-split 10000 --output-split-cfuncs 1000 -MAKEFLAGS OPT_FAST=-O1 \
  +define+PE_COUNT="$count" --hierarchical "$out/hier.vlt" syn/gate/cells.vlt -Wno-SPECIFYIGN -Wno-UNOPTFLAT \
  -Wno-fatal "$netlist" $cells syn/gate/pe_count_tb.sv > "$out/build.log" 2>&1
/usr/bin/time -v -o "$out/run.time" "$out/obj/Vpe_count_tb" > "$out/run.log" 2>&1
grep -q "^PE_COUNT $count fold" "$out/run.log" || { echo "pe-count FAILED: see $out/run.log"; exit 1; }

# The first Verilator pass is the last one to report, because it waits for the others
first=$(sed -n 's/.*Walltime.*allocated \([0-9.]*\) MB$/\1/p' "$out/build.log" | tail -1)
peak=$(sed -n 's/.*Maximum resident set size (kbytes): //p' "$out/build.time")
run=$(sed -n 's/.*Maximum resident set size (kbytes): //p' "$out/run.time")
echo "pe-count $count: first Verilator pass ${first} MB, largest build process $((peak / 1024)) MB, run $((run / 1024)) MB"

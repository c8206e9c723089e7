#!/bin/sh
# Place and route one unit of syn/pnr/units.txt with the stock flow.
# Usage: syn/pnr/run.sh <unit> <build folder>, from the repository root.
set -eu

unit=$1
out=$2
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts}"
root=$(pwd)

line=$(awk -v unit="$unit" '$1 == unit { print $2, $3, $4 }' syn/pnr/units.txt)
if [ -z "$line" ]; then
  echo "pnr: unit $unit is not in syn/pnr/units.txt" >&2
  exit 1
fi
set -- $line
top=$1
params=$2
macros=$3
[ "$params" = "-" ] && params=""
[ "$macros" = "-" ] && macros=""
macros=$(echo "$macros" | tr ',' ' ')

# Parameter overrides as the flow's key and value list
top_params=$(echo "$params" | tr ',=' '  ')

# Every RTL file of the design; the top picks what it needs
files=$(grep -v '^+' rtl/rzf.f | sed "s|^|$root/|" | tr '\n' ' ')

mkdir -p "$out"
cd "$out"
export PNR_ROOT="$root" PNR_TOP="$top" PNR_FILES="$files" PNR_MACROS="$macros" PNR_PARAMS="$top_params"
export NUM_CORES="${PNR_CORES:-2}"
config=$root/syn/pnr/config.mk
flow="make -f $FLOW_HOME/Makefile DESIGN_CONFIG=$config"

if ! $flow > flow.log 2>&1; then
  echo "pnr FAILED: $unit, see $out/flow.log" >&2
  tail -n 20 flow.log >&2
  exit 1
fi
$flow run RUN_SCRIPT="$root/syn/pnr/corners.tcl" > corners.log 2>&1 || {
  echo "pnr FAILED: $unit, corner timing did not run, see $out/corners.log" >&2
  exit 1
}
echo "pnr done: $unit"

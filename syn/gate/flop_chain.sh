#!/bin/sh
# Chain of flops in Icarus and in Verilator, with the vendor's flop models and with flops.v
# Usage: syn/gate/flop_chain.sh <build folder>, from the repository root.
set -u

out=$1
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts}"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
seq=$(ls "$cells"/*SEQ_RVT*.v)
buffers=$(ls "$cells"/*INVBUF_RVT*.v)
bench=syn/gate/flop_chain_tb.v
mkdir -p "$out"

# mismatches <name>: the count from the run log, or "none" when the run gave none
mismatches() {
  sed -n 's/^FLOP_CHAIN mismatches \([0-9]*\) of 40$/\1/p' "$out/$1.log" | grep . || echo none
}

iverilog -g2012 -s flop_chain_tb -o "$out/icarus.vvp" $bench $seq $buffers > "$out/icarus_build.log" 2>&1 &&
  vvp -n "$out/icarus.vvp" > "$out/icarus.log" 2>&1

for kind in vendor functional; do
  if [ $kind = vendor ]; then flops=$seq; else flops=syn/gate/flops.v; fi
  verilator --binary --timing --timescale 1ns/1ps --top-module flop_chain_tb -Wno-fatal -Wno-lint \
    -Wno-style -Wno-SPECIFYIGN --Mdir "$out/$kind" $bench $flops $buffers > "$out/${kind}_build.log" 2>&1 &&
    "$out/$kind/Vflop_chain_tb" > "$out/$kind.log" 2>&1
done

icarus=$(mismatches icarus)
vendor=$(mismatches vendor)
functional=$(mismatches functional)
echo "flop chain, cycles of 40 that differ from the RTL: Icarus $icarus," \
  "Verilator with the vendor models $vendor, Verilator with flops.v $functional"
if [ "$icarus" != 0 ] || [ "$functional" != 0 ]; then
  echo "gate-flops FAILED"
  exit 1
fi

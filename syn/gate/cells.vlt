`verilator_config
// The platform's cell models are the vendor's files, unchanged, and the
// netlists are written by Yosys, so their warnings are not ours to fix. Two
// warnings get past these file waivers, so gate.py turns them off on the
// command line instead: SPECIFYIGN, which comes while parsing, and
// UNOPTFLAT on the netlists' bit-level false loops. Our RTL has no specify
// blocks, and the RTL build keeps both warnings on.
lint_off -file "*/platforms/asap7/verilog/stdcell/*"
lint_off -file "*_gate.v"

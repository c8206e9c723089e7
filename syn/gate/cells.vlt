`verilator_config
// The platform's cell models are the vendor's files, unchanged, and the
// netlists are written by Yosys, so their warnings are not ours to fix. The
// cells' specify blocks warn while parsing, before this file applies, so
// gate.py turns SPECIFYIGN off on the command line; our RTL has none.
lint_off -file "*/platforms/asap7/verilog/stdcell/*"
lint_off -file "*_gate.v"

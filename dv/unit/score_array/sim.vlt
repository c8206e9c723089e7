`verilator_config
// Verilate the PE once and instantiate it 256 times; flattening every copy
// takes minutes of C++ compile for no gain in coverage.
hier_block -module "rzf_score_pe"

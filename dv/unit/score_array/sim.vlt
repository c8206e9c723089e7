`verilator_config
// Verilate each PE once and instantiate it 256 (or 32) times; flattening
// every copy takes minutes of C++ compile for no gain in coverage.
hier_block -module "rzf_score_pe"
hier_block -module "rzf_score_csum_pe"

`verilator_config
// Verilate the PE, the multiplier and the row sum once each and instantiate
// them many times; flattening every copy takes minutes of C++ compile for no
// gain.
hier_block -module "rzf_out_pe"
hier_block -module "rzf_fp32_mul"
hier_block -module "rzf_out_rowsum"

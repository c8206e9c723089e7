`verilator_config
// Verilate each PE, multiplier and row sum once and instantiate it hundreds
// of times; flattening every copy makes the testbench build about ten times
// longer. The bit-flip build flattens them, because a force cannot reach
// into a hierarchical block.
hier_block -module "rzf_score_pe"
hier_block -module "rzf_score_csum_pe"
hier_block -module "rzf_out_pe"
hier_block -module "rzf_fp32_mul"
hier_block -module "rzf_out_rowsum"

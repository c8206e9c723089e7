+incdir+rtl/include
rtl/fp/rzf_fp32_mul.v
rtl/fp/rzf_fp32_add.v

+incdir+rtl/include
rtl/norm/rzf_norm_newton.v
rtl/norm/rzf_norm_recip.v
rtl/norm/rzf_norm_log2.v
rtl/norm/rzf_norm_state.v
rtl/norm/rzf_norm_scale.v
rtl/norm/rzf_norm_buffer.v
rtl/score/rzf_lzc.v
rtl/score/rzf_acc_add.v
rtl/out/rzf_out_rowsum.v
rtl/norm/rzf_norm.v

+incdir+rtl/include
rtl/lockstep/rzf_ls_delay.v
rtl/lockstep/rzf_ls_cmp.v
rtl/lockstep/rzf_softmax_pair.v
rtl/lockstep/rzf_norm_pair.v

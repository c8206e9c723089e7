+incdir+rtl/include
rtl/softmax/rzf_exp2.v
rtl/softmax/rzf_softmax_mask.v
rtl/softmax/rzf_softmax_sum.v
rtl/softmax/rzf_softmax.v

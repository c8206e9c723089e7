# Unit synthesis of the two array PEs, timed alone at 480 MHz on the ASAP7
# slow corner. Needs FLOW_HOME; fails on negative setup slack.
SYN_PE_DIR ?= $(BUILD)/syn_pe
SYN_PE_SCORE_FILES := rtl/score/rzf_bf16_mul4.v rtl/score/rzf_lzc.v rtl/score/rzf_dot4.v rtl/score/rzf_acc_add.v \
	rtl/score/rzf_score_pe.v
SYN_PE_OUT_FILES := rtl/out/rzf_p16_mul4.v rtl/score/rzf_lzc.v rtl/score/rzf_dot4.v rtl/score/rzf_acc_add.v \
	rtl/out/rzf_out_pe.v

.PHONY: synth-unit-pe
synth-unit-pe:
	@syn/pe/run_pe.sh rzf_score_pe $(SYN_PE_DIR) $(SYN_PE_SCORE_FILES)
	@syn/pe/run_pe.sh rzf_out_pe $(SYN_PE_DIR) $(SYN_PE_OUT_FILES)

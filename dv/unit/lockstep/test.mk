UNIT_TESTS += lockstep
lockstep_TOP := tb_lockstep
lockstep_FILES := rtl/lockstep/rzf_ls_delay.v rtl/lockstep/rzf_ls_cmp.v dv/checkers/rzf_lockstep_chk.sv \
	dv/unit/lockstep/tb_lockstep.sv
lockstep_ARGS := +incdir+rtl/include

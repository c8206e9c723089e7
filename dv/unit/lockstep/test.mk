UNIT_TESTS += lockstep
lockstep_TOP := tb_lockstep
lockstep_FILES := rtl/lockstep/rzf_ls_delay.v rtl/lockstep/rzf_ls_cmp.v dv/checkers/rzf_lockstep_chk.sv \
	dv/unit/lockstep/tb_lockstep.sv
# An unoptimized build saves most of the build time.
lockstep_ARGS := +incdir+rtl/include -CFLAGS -O0

# Self-test against the deliberate test bugs listed in planted.py, each on a
# copy of the comparator (make test-full only, for CI time)
FULL_TESTS += lockstep_planted
lockstep_planted_TOP := tb_lockstep
$(BUILD)/unit/lockstep_planted/result: FORCE
	@$(PYTHON) dv/unit/lockstep/planted.py --out $(BUILD)/unit/lockstep_planted --verilator $(VERILATOR)

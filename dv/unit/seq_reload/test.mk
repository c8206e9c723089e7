UNIT_TESTS += seq_reload
seq_reload_TOP := tb_seq_reload
seq_reload_FILES := rtl/prim.f rtl/seq/rzf_seq_plan.v rtl/seq/rzf_seq_fill.v rtl/seq/rzf_seq_issue.v \
	rtl/seq/rzf_seq_drain.v rtl/seq/rzf_seq.v rtl/commit/rzf_commit_rec.v rtl/commit/rzf_commit.v \
	rtl/commit/rzf_reload_rec.v rtl/lockstep/rzf_ls_delay.v rtl/lockstep/rzf_ls_cmp.v rtl/lockstep/rzf_ls_release.v \
	rtl/lockstep/rzf_seq_pair.v dv/checkers/rzf_seq_chk.sv dv/checkers/rzf_lockstep_chk.sv \
	dv/checkers/rzf_seq_pair_chk.sv dv/checkers/rzf_ls_release_chk.sv \
	dv/unit/seq_reload/tb_seq_reload.sv
seq_reload_PLUSARGS := +seed=5

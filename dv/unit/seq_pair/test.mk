UNIT_TESTS += seq_pair
seq_pair_TOP := tb_seq_pair
seq_pair_FILES := rtl/prim.f rtl/seq/rzf_seq_plan.v rtl/seq/rzf_seq_fill.v rtl/seq/rzf_seq_issue.v \
	rtl/seq/rzf_seq_drain.v rtl/seq/rzf_seq.v rtl/commit/rzf_commit_rec.v rtl/commit/rzf_commit.v rtl/commit/rzf_reload_rec.v \
	rtl/lockstep/rzf_ls_delay.v rtl/lockstep/rzf_ls_cmp.v rtl/lockstep/rzf_ls_release.v rtl/lockstep/rzf_seq_pair.v \
	dv/checkers/rzf_seq_chk.sv dv/checkers/rzf_commit_chk.sv dv/checkers/rzf_lockstep_chk.sv \
	dv/checkers/rzf_seq_pair_chk.sv dv/checkers/rzf_ls_release_chk.sv \
	dv/unit/seq_pair/tb_seq_pair.sv
# The schedule test's seed, which also ends refetches by a release of the buffer
seq_pair_PLUSARGS := +seed=3

# The same testbench on the pair built without the safety layer, injections left out
# Outside CI: it adds no line or branch to the CI set and no mutant row uses it
FULL_TESTS += seq_pair_single
seq_pair_single_TOP := tb_seq_pair
seq_pair_single_FILES := $(seq_pair_FILES)
seq_pair_single_ARGS := -GSAFETY=0
seq_pair_single_PLUSARGS := $(seq_pair_PLUSARGS)

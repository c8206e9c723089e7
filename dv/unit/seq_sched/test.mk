UNIT_TESTS += seq_sched
seq_sched_TOP := tb_seq_sched
seq_sched_FILES := rtl/prim.f rtl/seq/rzf_seq_plan.v rtl/seq/rzf_seq_fill.v rtl/seq/rzf_seq_issue.v \
	rtl/seq/rzf_seq_drain.v rtl/seq/rzf_seq.v rtl/commit/rzf_commit_rec.v rtl/commit/rzf_commit.v \
	dv/checkers/rzf_seq_chk.sv dv/checkers/rzf_commit_chk.sv dv/unit/seq_sched/tb_seq_sched.sv
# This seed also ends refetches by a release of the buffer
seq_sched_PLUSARGS := +seed=3

UNIT_TESTS += replay
replay_TOP := tb_replay
replay_FILES := rtl/prim.f rtl/commit/rzf_commit_rec.v rtl/commit/rzf_commit.v rtl/commit/rzf_replay.v \
	dv/checkers/rzf_commit_chk.sv dv/checkers/rzf_replay_chk.sv dv/unit/replay/tb_replay.sv

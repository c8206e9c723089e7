UNIT_TESTS += commit_order commit_order_plain
commit_order_TOP := tb_commit_order
commit_order_FILES := rtl/prim.f rtl/commit/rzf_commit_rec.v rtl/commit/rzf_commit.v \
	dv/checkers/rzf_commit_chk.sv dv/unit/commit_order/tb_commit_order.sv
commit_order_ARGS :=
commit_order_plain_TOP := tb_commit_order
commit_order_plain_FILES := $(commit_order_FILES)
commit_order_plain_ARGS := -GSAFETY=0

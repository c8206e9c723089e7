UNIT_TESTS += regs_map regs_map_min
regs_map_TOP := tb_regs_map
regs_map_FILES := rtl/prim.f rtl/regs/rzf_perf_counter.v rtl/regs/rzf_regs_axil.v rtl/regs/rzf_regs_perf.v \
	rtl/regs/rzf_regs_status.v rtl/regs/rzf_regs.v \
	dv/checkers/rzf_axil_chk.sv dv/checkers/rzf_regs_chk.sv dv/unit/regs_map/tb_regs_map.sv
# The runs take a second; an unoptimized build saves most of the build time.
regs_map_ARGS := -CFLAGS -O0
regs_map_min_TOP := tb_regs_map
regs_map_min_FILES := $(regs_map_FILES)
regs_map_min_ARGS := $(regs_map_ARGS) -GRZF_HAS_FP8=0 -GRZF_HAS_BIAS=0 -GRZF_HAS_SAFETY=0

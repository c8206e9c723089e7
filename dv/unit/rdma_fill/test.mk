UNIT_TESTS += rdma_fill rdma_fill_min rdma_fill_rec_fatal
rdma_fill_TOP := tb_rdma_fill
rdma_fill_FILES := rtl/prim.f rtl/fp8/rzf_fp8.v rtl/rdma/rzf_rdma_mul.v rtl/rdma/rzf_rdma_plan.v \
	rtl/rdma/rzf_rdma_unpack.v rtl/rdma/rzf_rdma_add.v rtl/rdma/rzf_rdma_acc.v rtl/rdma/rzf_rdma_sum.v \
	rtl/rdma/rzf_rdma_fin.v rtl/rdma/rzf_rdma_fills.v rtl/rdma/rzf_rdma_req.v rtl/lockstep/rzf_ls_delay.v \
	rtl/lockstep/rzf_ls_cmp.v rtl/lockstep/rzf_rdma_plan_pair.v rtl/rdma/rzf_rdma_stream.v \
	rtl/rdma/rzf_rdma_issue.v rtl/rdma/rzf_rdma_rdata.v rtl/rdma/rzf_rdma_write.v rtl/rdma/rzf_rdma_rec.v \
	rtl/rdma/rzf_rdma.v dv/checkers/rzf_lockstep_chk.sv dv/checkers/rzf_prim_queue_chk.sv \
	dv/checkers/rzf_fifo_chk.sv dv/checkers/rzf_skid_chk.sv dv/checkers/rzf_axi_rd_chk.sv \
	dv/checkers/rzf_rdma_chk.sv dv/checkers/rzf_rdma_req_chk.sv dv/unit/rdma_fill/rdma_tb_pkg.sv \
	dv/unit/rdma_fill/rdma_axi_slave.sv dv/unit/rdma_fill/tb_rdma_fill.sv
rdma_fill_ARGS := -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC --unroll-count 4

# The build without FP8 and without the safety layer
rdma_fill_min_TOP := $(rdma_fill_TOP)
rdma_fill_min_FILES := $(rdma_fill_FILES)
rdma_fill_min_ARGS := $(rdma_fill_ARGS) -GHasFp8=0 -GHasSafety=0

# The same run with the stuck planner-pair case at its end
rdma_fill_rec_fatal_TOP := $(rdma_fill_TOP)
rdma_fill_rec_fatal_FILES := $(rdma_fill_FILES)
rdma_fill_rec_fatal_ARGS := $(rdma_fill_ARGS)

# The model's E4M3 table first
define rdma_fill_rule
$$(BUILD)/unit/$(1)/result: FORCE
	@mkdir -p $$(@D)
	@rm -f $$@
	@if $$(PYTHON) dv/unit/rdma_fill/gen_e4m3_table.py $$(@D)/e4m3.hex > $$(@D)/table.log 2>&1; then \
	  $$(PYTHON) scripts/run_tests.py unit --name $(1) --top '$$($(1)_TOP)' --out $$(@D) \
	    --seed $$(or $$($(1)_SEED),$$(UNIT_SEED)) --timeout $$(UNIT_TIMEOUT) \
	    --build-timeout $$(UNIT_BUILD_TIMEOUT) --verilator $$(VERILATOR) \
	    --extra='$$($(1)_ARGS)' --plusargs='+e4m3_table=$$(@D)/e4m3.hex $(2)' --files $$($(1)_FILES); \
	else \
	  echo "FAIL table generation, see $$(@D)/table.log" > $$@; \
	  echo "FAIL $(1): table generation, see $$(@D)/table.log"; \
	fi
endef
$(eval $(call rdma_fill_rule,rdma_fill))
$(eval $(call rdma_fill_rule,rdma_fill_min))
$(eval $(call rdma_fill_rule,rdma_fill_rec_fatal,+rec_fatal))

# Mutant row 41 (the main planner's br_id tied to ones) cannot be killed by a
# test: the planner's chain IDs go nowhere in the pair. This proves it.
UNIT_TESTS += rdma_pair_equiv
$(BUILD)/unit/rdma_pair_equiv/result: FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@$(PYTHON) dv/unit/rdma_fill/equiv_mutant.py --id 41 --ignore u_main.br_id --out $(@D) \
	  --yosys $(YOSYS) > $(@D)/run.log 2>&1 || test -f $@ || echo "FAIL crashed, see $(@D)/run.log" > $@
	@echo "$$(cat $@ | cut -d' ' -f1) rdma_pair_equiv"

# Write-side rules of the rdma_wr proof
rdma_fill_FILES += dv/checkers/rzf_rdma_wr_chk.sv
rdma_fill_min_FILES += dv/checkers/rzf_rdma_wr_chk.sv
rdma_fill_rec_fatal_FILES += dv/checkers/rzf_rdma_wr_chk.sv

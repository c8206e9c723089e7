UNIT_TESTS += prim_fifo
prim_fifo_TOP := tb_prim_fifo
prim_fifo_FILES := rtl/prim.f dv/checkers/rzf_prim_queue_chk.sv dv/checkers/rzf_fifo_chk.sv \
	dv/unit/prim_common/prim_queue_harness.sv dv/unit/prim_fifo/tb_prim_fifo.sv

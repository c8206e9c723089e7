UNIT_TESTS += prim_skid
prim_skid_TOP := tb_prim_skid
prim_skid_FILES := rtl/prim.f dv/checkers/rzf_prim_queue_chk.sv dv/checkers/rzf_skid_chk.sv \
	dv/unit/prim_common/prim_queue_harness.sv dv/unit/prim_skid/tb_prim_skid.sv

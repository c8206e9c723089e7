UNIT_TESTS += prim_ecc256
prim_ecc256_TOP := tb_prim_ecc256
prim_ecc256_FILES := rtl/prim.f dv/unit/prim_common/prim_secded_ref.sv \
	dv/unit/prim_ecc256/tb_prim_ecc256.sv

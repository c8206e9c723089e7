UNIT_TESTS += prim_secded72
prim_secded72_TOP := tb_prim_secded72
prim_secded72_FILES := rtl/prim.f dv/unit/prim_common/prim_secded_ref.sv \
	dv/unit/prim_secded72/tb_prim_secded72.sv

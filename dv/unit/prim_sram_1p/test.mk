UNIT_TESTS += prim_sram_1p
prim_sram_1p_TOP := tb_prim_sram_1p
prim_sram_1p_FILES := rtl/prim.f dv/unit/prim_sram_1p/tb_prim_sram_1p.sv

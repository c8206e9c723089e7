UNIT_TESTS += prim_reset_sync
prim_reset_sync_TOP := tb_prim_reset_sync
prim_reset_sync_FILES := rtl/prim.f dv/unit/prim_reset_sync/tb_prim_reset_sync.sv

UNIT_TESTS += prim_ecc_bank
prim_ecc_bank_TOP := tb_prim_ecc_bank
prim_ecc_bank_FILES := rtl/prim.f dv/checkers/rzf_ecc_bank_chk.sv dv/unit/prim_ecc_bank/tb_prim_ecc_bank.sv

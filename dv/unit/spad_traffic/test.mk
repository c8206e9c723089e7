UNIT_TESTS += spad_traffic spad_traffic_nosafety
spad_traffic_TOP := tb_spad_traffic
spad_traffic_FILES := rtl/prim.f rtl/spad/rzf_spad_arb.v rtl/spad/rzf_spad_banks.v rtl/spad/rzf_spad_err.v \
	rtl/spad/rzf_spad_rs.v rtl/spad/rzf_spad_scrub.v rtl/spad/rzf_spad_guard.v rtl/spad/rzf_spad_rdpath.v rtl/spad/rzf_spad.v \
	dv/checkers/rzf_ecc_bank_chk.sv dv/checkers/rzf_spad_chk.sv dv/unit/spad_traffic/tb_spad_traffic.sv
spad_traffic_ARGS := -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC --unroll-count 4
spad_traffic_nosafety_TOP := tb_spad_traffic
spad_traffic_nosafety_FILES := $(spad_traffic_FILES)
spad_traffic_nosafety_ARGS := $(spad_traffic_ARGS) -GRZF_HAS_SAFETY=0

UNIT_TESTS += pe_dot4
pe_dot4_TOP := tb_pe_dot4
pe_dot4_FILES := rtl/score/rzf_bf16_mul4.v rtl/out/rzf_p16_mul4.v rtl/score/rzf_lzc.v rtl/score/rzf_dot4.v \
	rtl/fp/rzf_fp32_mul.v dv/unit/pe_dot4/tb_pe_dot4.sv
pe_dot4_ARGS := +incdir+rtl/include
pe_dot4_PLUSARGS := +vectors=$(BUILD)/unit/pe_dot4/vectors

# Vectors from the reference model, random and directed
$(BUILD)/unit/pe_dot4/result: $(BUILD)/unit/pe_dot4/vectors/dot4.txt
$(BUILD)/unit/pe_dot4/vectors/dot4.txt: dv/model/rzf_vectors.py dv/model/rzf_arith.py dv/unit/pe_dot4/pe_directed.py \
		dv/tests/cases/pe_directed.json
	@mkdir -p $(@D)
	$(PYTHON) dv/model/rzf_vectors.py $(@D) --count 3000 --seed 11
	$(PYTHON) dv/unit/pe_dot4/pe_directed.py dv/tests/cases/pe_directed.json $(@D)

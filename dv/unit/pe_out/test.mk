UNIT_TESTS += pe_out
pe_out_TOP := tb_pe_out
pe_out_FILES := rtl/out/rzf_p16_mul4.v rtl/score/rzf_lzc.v rtl/score/rzf_dot4.v rtl/score/rzf_acc_add.v \
	rtl/out/rzf_out_pe.v rtl/fp/rzf_fp32_mul.v dv/unit/pe_out/tb_pe_out.sv
pe_out_ARGS := +incdir+rtl/include
pe_out_PLUSARGS := +vectors=$(BUILD)/unit/pe_out/vectors

# Vectors from the reference model, random and directed
$(BUILD)/unit/pe_out/result: $(BUILD)/unit/pe_out/vectors/output_pe.txt
$(BUILD)/unit/pe_out/vectors/output_pe.txt: dv/model/rzf_vectors.py dv/model/rzf_arith.py dv/unit/pe_dot4/pe_directed.py \
		dv/tests/cases/pe_directed.json
	@mkdir -p $(@D)
	$(PYTHON) dv/model/rzf_vectors.py $(@D) --count 4000 --seed 13
	$(PYTHON) dv/unit/pe_dot4/pe_directed.py dv/tests/cases/pe_directed.json $(@D)

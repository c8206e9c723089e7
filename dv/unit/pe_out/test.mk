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

# Checksum PE of the output array against the model's Output checksum
UNIT_TESTS += pe_out_checksum
pe_out_checksum_TOP := tb_checksum_pe
pe_out_checksum_FILES := rtl/score/rzf_lzc.v rtl/score/rzf_dot4.v rtl/score/rzf_acc_add.v rtl/fp/rzf_fp32_mul.v \
	rtl/out/rzf_out_checksum_pe.v dv/unit/pe_out/tb_checksum_pe.sv
pe_out_checksum_ARGS := +incdir+rtl/include
pe_out_checksum_PLUSARGS := +vectors=$(BUILD)/unit/pe_out_checksum/vectors/checksum_pe.txt

$(BUILD)/unit/pe_out_checksum/result: $(BUILD)/unit/pe_out_checksum/vectors/checksum_pe.txt
$(BUILD)/unit/pe_out_checksum/vectors/checksum_pe.txt: dv/unit/pe_out/gen_checksum_pe.py dv/model/rzf_arith.py \
		dv/model/rzf_vectors.py
	@mkdir -p $(@D)
	$(PYTHON) dv/unit/pe_out/gen_checksum_pe.py $@ --count 3000 --seed 31

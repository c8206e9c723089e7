UNIT_TESTS += pe_score
pe_score_TOP := tb_pe_score
pe_score_FILES := rtl/score/rzf_bf16_mul4.v rtl/score/rzf_lzc.v rtl/score/rzf_dot4.v rtl/score/rzf_acc_add.v \
	rtl/score/rzf_score_pe.v dv/unit/pe_score/tb_pe_score.sv
pe_score_ARGS := +incdir+rtl/include
pe_score_PLUSARGS := +vectors=$(BUILD)/unit/pe_score/vectors

# Vectors from the reference model, random and directed
$(BUILD)/unit/pe_score/result: $(BUILD)/unit/pe_score/vectors/score_pe.txt
$(BUILD)/unit/pe_score/vectors/score_pe.txt: dv/model/rzf_vectors.py dv/model/rzf_arith.py dv/unit/pe_dot4/pe_directed.py \
		dv/tests/cases/pe_directed.json
	@mkdir -p $(@D)
	$(PYTHON) dv/model/rzf_vectors.py $(@D) --count 4000 --seed 12
	$(PYTHON) dv/unit/pe_dot4/pe_directed.py dv/tests/cases/pe_directed.json $(@D)

UNIT_TESTS += pe_csum
pe_csum_TOP := tb_pe_csum
pe_csum_FILES := rtl/score/rzf_lzc.v rtl/score/rzf_dot4.v rtl/score/rzf_acc_add.v rtl/score/rzf_score_csum_pe.v \
	dv/unit/pe_score/tb_pe_csum.sv
pe_csum_ARGS := +incdir+rtl/include
pe_csum_PLUSARGS := +vectors=$(BUILD)/unit/pe_csum/vectors

# Vectors from the reference model, random and directed
$(BUILD)/unit/pe_csum/result: $(BUILD)/unit/pe_csum/vectors/score_checksum.txt
$(BUILD)/unit/pe_csum/vectors/score_checksum.txt: dv/model/rzf_vectors.py dv/model/rzf_arith.py \
		dv/unit/pe_score/gen_csum_directed.py
	@mkdir -p $(@D)
	$(PYTHON) dv/model/rzf_vectors.py $(@D) --count 10000 --seed 13
	$(PYTHON) dv/unit/pe_score/gen_csum_directed.py $(@D)

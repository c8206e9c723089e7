UNIT_TESTS += wdma_write wdma_write_single
wdma_write_TOP := tb_wdma_write
wdma_write_FILES := rtl/prim.f rtl/wdma/rzf_wdma_addr.v rtl/lockstep/rzf_ls_delay.v rtl/lockstep/rzf_ls_cmp.v \
	rtl/lockstep/rzf_wdma_addr_pair.v rtl/wdma/rzf_wdma_pack.v rtl/wdma/rzf_wdma_buf.v \
	rtl/wdma/rzf_wdma.v dv/checkers/rzf_prim_queue_chk.sv dv/checkers/rzf_fifo_chk.sv \
	dv/checkers/rzf_skid_chk.sv dv/checkers/rzf_axi_wr_chk.sv dv/checkers/rzf_lockstep_chk.sv \
	dv/checkers/rzf_wdma_chk.sv dv/unit/wdma_write/tb_wdma_write.sv
# The run takes a second; an unoptimized build saves most of the build time.
wdma_write_ARGS := -CFLAGS -O0

# The same testbench on the write DMA built without the safety layer
wdma_write_single_TOP := tb_wdma_write
wdma_write_single_FILES := $(wdma_write_FILES)
wdma_write_single_ARGS := $(wdma_write_ARGS) -GHasSafety=0

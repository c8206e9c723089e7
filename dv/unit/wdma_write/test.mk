UNIT_TESTS += wdma_write
wdma_write_TOP := tb_wdma_write
wdma_write_FILES := rtl/prim.f rtl/wdma/rzf_wdma_addr.v rtl/wdma/rzf_wdma_pack.v rtl/wdma/rzf_wdma_buf.v \
	rtl/wdma/rzf_wdma.v dv/checkers/rzf_prim_queue_chk.sv dv/checkers/rzf_fifo_chk.sv \
	dv/checkers/rzf_skid_chk.sv dv/checkers/rzf_axi_wr_chk.sv dv/checkers/rzf_wdma_chk.sv \
	dv/unit/wdma_write/tb_wdma_write.sv
# The run takes a second; an unoptimized build saves most of the build time.
wdma_write_ARGS := -CFLAGS -O0

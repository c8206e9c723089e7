UNIT_TESTS += rdma_fill
rdma_fill_TOP := tb_rdma_fill
rdma_fill_FILES := rtl/prim.f rtl/rdma/rzf_rdma_mul.v rtl/rdma/rzf_rdma_plan.v rtl/rdma/rzf_rdma_unpack.v \
	rtl/rdma/rzf_rdma_fin.v rtl/rdma/rzf_rdma_fills.v rtl/rdma/rzf_rdma.v dv/checkers/rzf_prim_queue_chk.sv dv/checkers/rzf_fifo_chk.sv dv/checkers/rzf_skid_chk.sv \
	dv/checkers/rzf_axi_rd_chk.sv dv/checkers/rzf_rdma_chk.sv dv/unit/rdma_fill/rdma_tb_pkg.sv \
	dv/unit/rdma_fill/rdma_axi_slave.sv dv/unit/rdma_fill/tb_rdma_fill.sv
rdma_fill_ARGS := -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC --unroll-count 4

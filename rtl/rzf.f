+incdir+rtl/include
rtl/prim/rzf_secded72_enc.v
rtl/prim/rzf_secded72_dec.v
rtl/prim/rzf_ecc256_enc.v
rtl/prim/rzf_ecc256_dec.v
rtl/prim/rzf_ecc256_addr.v
rtl/prim/rzf_sram_1p_model.v
rtl/prim/rzf_sram_1p.v
rtl/prim/rzf_ecc_bank.v
rtl/prim/rzf_reset_sync.v
rtl/prim/rzf_fifo_clear.v
rtl/prim/rzf_fifo.v
rtl/prim/rzf_skid_clear.v
rtl/prim/rzf_skid.v
rtl/prim/rzf_tile_loader.v
rtl/fp/rzf_fp32_add.v
rtl/fp/rzf_fp32_mul.v
rtl/score/rzf_acc_add.v
rtl/score/rzf_bf16_mul4.v
rtl/score/rzf_dot4.v
rtl/score/rzf_lzc.v
rtl/score/rzf_score_ctrl.v
rtl/score/rzf_score_drain.v
rtl/score/rzf_score_kregs.v
rtl/score/rzf_score_pe.v
rtl/score/rzf_score_stage.v
rtl/score/rzf_score_bias.v
rtl/score/rzf_score_array.v
rtl/score/rzf_score_check.v
rtl/score/rzf_score_csum_pe.v
rtl/score/rzf_score_sums.v
rtl/out/rzf_out_base.v
rtl/out/rzf_out_ctrl.v
rtl/out/rzf_out_pbuf.v
rtl/out/rzf_out_pe.v
rtl/out/rzf_out_vregs.v
rtl/out/rzf_p16_mul4.v
rtl/out/rzf_out_array.v
rtl/out/rzf_out_check.v
rtl/out/rzf_out_parity.v
rtl/out/rzf_out_checksum_pe.v
rtl/out/rzf_out_cksum.v
rtl/out/rzf_out_rowsum.v
rtl/softmax/rzf_exp2.v
rtl/softmax/rzf_softmax_mask.v
rtl/softmax/rzf_softmax_sum.v
rtl/softmax/rzf_softmax.v
rtl/norm/rzf_norm_buffer.v
rtl/norm/rzf_norm_log2.v
rtl/norm/rzf_norm_newton.v
rtl/norm/rzf_norm_recip.v
rtl/norm/rzf_norm_scale.v
rtl/norm/rzf_norm_state.v
rtl/norm/rzf_norm.v
rtl/lockstep/rzf_ls_cmp.v
rtl/lockstep/rzf_ls_delay.v
rtl/lockstep/rzf_norm_pair.v
rtl/lockstep/rzf_softmax_pair.v
rtl/spad/rzf_spad_arb.v
rtl/spad/rzf_spad_banks.v
rtl/spad/rzf_spad_err.v
rtl/spad/rzf_spad_rs.v
rtl/spad/rzf_spad_scrub.v
rtl/spad/rzf_spad_guard.v
rtl/spad/rzf_spad_rdpath.v
rtl/spad/rzf_spad.v
rtl/fp8/rzf_fp8.v
rtl/rdma/rzf_rdma_fills.v
rtl/rdma/rzf_rdma_fin.v
rtl/rdma/rzf_rdma_mul.v
rtl/rdma/rzf_rdma_plan.v
rtl/rdma/rzf_rdma_unpack.v
rtl/rdma/rzf_rdma_acc.v
rtl/rdma/rzf_rdma_add.v
rtl/rdma/rzf_rdma_sum.v
rtl/rdma/rzf_rdma_req.v
rtl/lockstep/rzf_rdma_plan_pair.v
rtl/rdma/rzf_rdma_stream.v
rtl/rdma/rzf_rdma_issue.v
rtl/rdma/rzf_rdma_rdata.v
rtl/rdma/rzf_rdma_write.v
rtl/rdma/rzf_rdma_rec.v
rtl/rdma/rzf_rdma.v
rtl/wdma/rzf_wdma_addr.v
rtl/wdma/rzf_wdma_buf.v
rtl/wdma/rzf_wdma_pack.v
rtl/lockstep/rzf_wdma_addr_pair.v
rtl/wdma/rzf_wdma.v
rtl/regs/rzf_perf_counter.v
rtl/regs/rzf_regs_axil.v
rtl/regs/rzf_regs_perf.v
rtl/regs/rzf_regs_status.v
rtl/regs/rzf_regs.v
rtl/jobq/rzf_jobq_check.v
rtl/jobq/rzf_jobq_store.v
rtl/jobq/rzf_jobq_fetch.v
rtl/jobq/rzf_jobq_record.v
rtl/jobq/rzf_jobq_ctrl.v
rtl/jobq/rzf_jobq.v
rtl/seq/rzf_seq_drain.v
rtl/seq/rzf_seq_fill.v
rtl/seq/rzf_seq_issue.v
rtl/seq/rzf_seq_plan.v
rtl/seq/rzf_seq.v
rtl/commit/rzf_commit_rec.v
rtl/commit/rzf_commit.v
rtl/commit/rzf_reload_rec.v
rtl/commit/rzf_replay.v
rtl/lockstep/rzf_ls_release.v
rtl/lockstep/rzf_seq_pair.v
rtl/fault/rzf_fault_events.v
rtl/fault/rzf_fault_inject.v
rtl/fault/rzf_fault_selftest.v
rtl/fault/rzf_fault.v
rtl/top/rzf_top.v

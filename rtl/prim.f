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

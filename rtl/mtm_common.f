+incdir+rtl/include
rtl/common/mtm_ram_sp.v
rtl/common/mtm_ram_2p.v
rtl/common/mtm_fifo_ptr.v
rtl/common/mtm_fifo.v
rtl/common/mtm_fifo_ram.v
rtl/common/mtm_rr_arb.v
rtl/common/mtm_secded_enc.v
rtl/common/mtm_secded_dec.v
rtl/common/mtm_lfsr.v
rtl/common/mtm_freelist.v
rtl/common/mtm_scrub_port.v

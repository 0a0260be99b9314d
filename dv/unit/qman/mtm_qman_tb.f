+incdir+rtl/include
+incdir+dv/sva
-f rtl/mtm_common.f
rtl/mtm_qman_engine.v
rtl/mtm_qman_entries.v
rtl/mtm_qman_flush.v
rtl/mtm_qman.v
dv/sva/mtm_ram_sva.sv
dv/sva/mtm_fifo_sva.sv
dv/sva/mtm_freelist_sva.sv
dv/sva/mtm_qman_sva.sv
dv/sva/mtm_qman_formal_sva.sv
dv/unit/qman/mtm_qman_tb.sv

+incdir+dv/sva
-f rtl/mtm_common.f
dv/sva/mtm_ram_sva.sv
dv/sva/mtm_fifo_sva.sv
dv/sva/mtm_freelist_sva.sv
dv/sva/mtm_freelist_formal_sva.sv
dv/unit/common/mtm_freelist_tb.sv

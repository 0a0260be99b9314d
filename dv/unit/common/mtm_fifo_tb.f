+incdir+dv/sva
-f rtl/mtm_common.f
dv/sva/mtm_ram_sva.sv
dv/sva/mtm_fifo_sva.sv
dv/unit/common/mtm_fifo_tb.sv

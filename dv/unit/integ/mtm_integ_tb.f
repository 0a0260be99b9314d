+incdir+rtl/include
+incdir+dv/sva
-f rtl/mtm_common.f
rtl/mtm_integ.v
dv/sva/mtm_fifo_sva.sv
dv/sva/mtm_integ_sva.sv
dv/unit/integ/mtm_integ_tb.sv

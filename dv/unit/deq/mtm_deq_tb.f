+incdir+rtl/include
+incdir+dv/sva
-f rtl/mtm_common.f
rtl/mtm_deq_reader.v
rtl/mtm_deq_output.v
rtl/mtm_deq.v
dv/sva/mtm_fifo_sva.sv
dv/sva/mtm_deq_sva.sv
dv/unit/deq/mtm_deq_tb.sv

+incdir+rtl/include
+incdir+dv/sva
-f rtl/mtm_common.f
rtl/mtm_enq_writer.v
rtl/mtm_enq_records.v
rtl/mtm_enq.v
dv/sva/mtm_fifo_sva.sv
dv/sva/mtm_enq_sva.sv
dv/sva/mtm_enq_formal_sva.sv
dv/unit/enq/mtm_enq_tb.sv

+incdir+rtl/include
+incdir+dv/sva
-f rtl/mtm_common.f
rtl/mtm_shape_add.v
rtl/mtm_shape_refill.v
rtl/mtm_shape_beams.v
rtl/mtm_shape_queues.v
rtl/mtm_shape.v
dv/sva/mtm_ram_sva.sv
dv/sva/mtm_fifo_sva.sv
dv/sva/mtm_shape_sva.sv
dv/unit/shape/mtm_shape_commit_tb.sv

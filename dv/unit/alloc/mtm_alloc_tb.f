+incdir+rtl/include
+incdir+dv/sva
-f rtl/mtm_common.f
rtl/mtm_alloc.v
dv/sva/mtm_alloc_sva.sv
dv/sva/mtm_alloc_formal_sva.sv
dv/unit/alloc/mtm_alloc_tb.sv

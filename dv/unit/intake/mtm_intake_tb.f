+incdir+rtl/include
+incdir+dv/sva
-f rtl/mtm_common.f
rtl/mtm_intake_policer.v
rtl/mtm_intake.v
dv/sva/mtm_fifo_sva.sv
dv/sva/mtm_ram_sva.sv
dv/sva/mtm_intake_sva.sv
dv/sva/mtm_intake_policer_sva.sv
dv/unit/intake/mtm_intake_tb.sv

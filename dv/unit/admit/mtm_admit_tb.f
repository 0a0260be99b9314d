+incdir+rtl/include
+incdir+dv/sva
-f rtl/mtm_common.f
rtl/mtm_admit_accounts.v
rtl/mtm_admit_copies.v
rtl/mtm_admit.v
dv/sva/mtm_fifo_sva.sv
dv/sva/mtm_ram_sva.sv
dv/sva/mtm_admit_sva.sv
dv/unit/admit/mtm_admit_tb.sv

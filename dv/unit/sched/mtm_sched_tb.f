+incdir+rtl/include
-f rtl/mtm_common.f
rtl/mtm_sched.v
dv/sva/mtm_ram_sva.sv
dv/sva/mtm_fifo_sva.sv
dv/sva/mtm_rr_arb_sva.sv
dv/sva/mtm_sched_sva.sv
dv/sva/mtm_sched_formal_sva.sv
dv/unit/sched/mtm_sched_tb.sv

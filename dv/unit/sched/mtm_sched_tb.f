+incdir+rtl/include
+incdir+dv/sva
-f rtl/mtm_common.f
rtl/mtm_sched_arb.v
rtl/mtm_sched_state.v
rtl/mtm_sched_beam.v
rtl/mtm_sched_engine.v
rtl/mtm_sched_store.v
rtl/mtm_sched.v
dv/sva/mtm_ram_sva.sv
dv/sva/mtm_fifo_sva.sv
dv/sva/mtm_rr_arb_sva.sv
dv/sva/mtm_sched_sva.sv
dv/sva/mtm_sched_formal_sva.sv
dv/unit/sched/mtm_sched_tb.sv

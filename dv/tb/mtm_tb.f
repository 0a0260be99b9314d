-f rtl/mtm_top.f
+incdir+rtl/include
+incdir+dv/sva
dv/tb/mtm_tb_pkg.sv
dv/sva/mtm_ports_sva.sv
dv/sva/mtm_admit_sva.sv
dv/sva/mtm_alloc_sva.sv
dv/sva/mtm_alloc_formal_sva.sv
dv/sva/mtm_ctrl_sva.sv
dv/sva/mtm_deq_sva.sv
dv/sva/mtm_enq_sva.sv
dv/sva/mtm_enq_formal_sva.sv
dv/sva/mtm_fifo_sva.sv
dv/sva/mtm_freelist_sva.sv
dv/sva/mtm_freelist_formal_sva.sv
dv/sva/mtm_intake_policer_sva.sv
dv/sva/mtm_intake_sva.sv
dv/sva/mtm_integ_sva.sv
dv/sva/mtm_qman_sva.sv
dv/sva/mtm_qman_formal_sva.sv
dv/sva/mtm_ram_sva.sv
dv/sva/mtm_rr_arb_sva.sv
dv/sva/mtm_sched_sva.sv
dv/sva/mtm_sched_formal_sva.sv
dv/sva/mtm_shape_sva.sv
dv/sva/mtm_stats_sva.sv
dv/tb/mtm_tb_host.sv
dv/tb/mtm_tb_source.sv
dv/tb/mtm_tb_sink.sv
dv/tb/mtm_tb_axi_mem.sv
dv/tb/tb_top.sv

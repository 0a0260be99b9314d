-f rtl/mtm_top.f
+incdir+rtl/include
dv/tb/mtm_tb_pkg.sv
dv/sva/mtm_ports_sva.sv
dv/sva/mtm_alloc_formal_sva.sv
dv/sva/mtm_enq_formal_sva.sv
dv/tb/mtm_tb_host.sv
dv/tb/mtm_tb_source.sv
dv/tb/mtm_tb_sink.sv
dv/tb/mtm_tb_axi_mem.sv
dv/tb/tb_top.sv

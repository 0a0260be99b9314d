+incdir+rtl/include
+incdir+dv/sva
dv/unit/common/mtm_sram_models.sv
dv/tb/mtm_tb_pkg.sv
dv/sva/mtm_ports_sva.sv
dv/gate/mtm_gate_sva.sv
dv/tb/mtm_tb_host.sv
dv/tb/mtm_tb_source.sv
dv/tb/mtm_tb_sink.sv
dv/tb/mtm_tb_axi_mem.sv
dv/tb/tb_top.sv

+incdir+rtl/include
+incdir+dv/sva
-f rtl/mtm_common.f
rtl/mtm_stats_pipe.v
rtl/mtm_stats.v
dv/sva/mtm_ram_sva.sv
dv/sva/mtm_fifo_sva.sv
dv/sva/mtm_stats_sva.sv
dv/unit/stats/mtm_stats_tb.sv

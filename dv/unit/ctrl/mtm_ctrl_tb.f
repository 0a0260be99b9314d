+incdir+rtl/include
+incdir+dv/sva
rtl/mtm_ctrl_counters.v
rtl/mtm_ctrl.v
dv/sva/mtm_ctrl_sva.sv
dv/unit/ctrl/mtm_ctrl_tb.sv

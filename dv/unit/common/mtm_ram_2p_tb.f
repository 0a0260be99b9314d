-f rtl/mtm_common.f
dv/sva/mtm_ram_sva.sv
dv/unit/common/mtm_ram_2p_tb.sv

-f rtl/mtm_common.f
dv/sva/mtm_ram_sva.sv
dv/unit/common/mtm_secded_check.sv
dv/unit/common/mtm_secded_tb.sv

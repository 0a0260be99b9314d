`verilator_config

// Registers are word aligned, so the byte offset of an access is ignored
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_ctrl.v" -match "*'s_axil_awaddr'[1:0]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_ctrl.v" -match "*'s_axil_araddr'[1:0]*"

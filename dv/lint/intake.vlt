`verilator_config

// The policer is not built yet, so its index width and TUSER fields have no reader
lint_off -rule UNUSEDPARAM -file "*rtl/mtm_intake.v" -match "*POLICER_W*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_intake.v" -match "*s_axis_tuser*"

// The output FIFO cannot overflow because reads are issued against its free slots,
// and the header FIFO level is not needed
lint_off -rule PINCONNECTEMPTY -file "*rtl/mtm_intake.v" -match "*s_ready*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/mtm_intake.v" -match "*count*"

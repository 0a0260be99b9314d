`verilator_config

// At reduced group widths the upper group bits of TUSER have no reader
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_intake.v" -match "*s_axis_tuser*"

// A policer write keeps the low 24 bits of its value, the width of the widest field
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_intake_policer.v" -match "*'host_req_data'*"

// The output FIFO cannot overflow because reads are issued against its free slots
lint_off -rule PINCONNECTEMPTY -file "*rtl/mtm_intake.v" -match "*s_ready*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/mtm_intake.v" -match "*count*"

// The statistics unit does not take intake's events yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_top.v" -match "*'intake_ev_*"

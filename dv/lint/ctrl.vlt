`verilator_config

// Registers are word aligned, so the byte offset of an access is ignored
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_ctrl.v" -match "*'s_axil_awaddr'[1:0]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_ctrl.v" -match "*'s_axil_araddr'[1:0]*"

// Control outputs whose readers (admit's WRED draw, the shadow banks of shape and
// sched) are not wired in the top yet. Each line goes when its reader lands.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_top.v" -match "*'cfg_lfsr_seed'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_top.v" -match "*'lfsr_load'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_top.v" -match "*'commit_pulse'*"

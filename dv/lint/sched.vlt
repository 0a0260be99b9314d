`verilator_config

// The table has no field above 16 bits to write
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_sched.v" -match "*'host_req_data'*"

// Read only by the bound checker, which matches every answer with its pop
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_sched.v" -match "*'outstanding_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_sched.v" -match "*'outstanding_queue'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_sched.v" -match "*'outstanding_fill'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_sched.v" -match "*'pop_fill'*"

// Read only by the bound checker, which checks that no quarantined queue is chosen and
// times decisions from the grant
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_sched.v" -match "*'quarantined_reg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_sched.v" -match "*'grant_valid'*"

`verilator_config

// Every event bus has the same fields, and policed, WRED, threshold, exhausted and
// flush drops count no bytes
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_stats.v" -match "*'intake_ev_length'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_stats.v" -match "*'admit_ev_length'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_stats.v" -match "*'qman_ev_length'*"

// The statistics tables have no writable field
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_stats.v" -match "*'host_req_data'*"

// Read only by the bound checker, which asserts that no event FIFO overflows
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_stats.v" -match "*'fifo_full_n'*"

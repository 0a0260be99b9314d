`verilator_config

// Every event bus has the same fields, and drops count no bytes
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_stats.v" -match "*'intake_ev_length'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_stats.v" -match "*'admit_ev_length'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_stats.v" -match "*'enq_ev_length'*"

// The statistics tables have no writable field
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_stats.v" -match "*'host_req_data'*"

// Read only by the bound checker, which asserts that no event FIFO overflows
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_stats.v" -match "*'fifo_full_n'*"

// Read only by the unit testbench, which reports how full each FIFO became. A snapshot
// waits only for the intake and admit FIFOs.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_stats.v" -match "*'enq_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_stats.v" -match "*'deq_count'*"

// The global counters count the statistics events, so the older drop pulses of admit,
// which its unit testbench and checker still read, stay open in the top
lint_off -rule PINCONNECTEMPTY -file "*rtl/mtm_top.v" -match "*'drop_valid'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/mtm_top.v" -match "*'drop_reason'*"

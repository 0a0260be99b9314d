`verilator_config

// QUEUE_STATE has no writable field
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_qman.v" -match "*'host_req_data'*"

// The free count is read only by the bound checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_qman.v" -match "*'free_count'*"

// The entry word keeps the full-size field positions, so at small sizes some decoded
// bits have no reader
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_qman.v" -match "*'entry_fields'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_qman.v" -match "*'list_fields'*"

// Every output FIFO is filled only when the issue check left room for every command
// in flight (the checker asserts no overflow)
lint_off -rule PINCONNECTEMPTY -file "*rtl/mtm_qman.v" -match "*s_ready*"

// Queues are handled alike whatever their beam, so the beam width is unused
lint_off -rule UNUSEDPARAM -file "*rtl/mtm_qman.v" -match "*'BEAM_W'*"

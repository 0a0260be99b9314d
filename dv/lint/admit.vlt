`verilator_config

// The beam of a unicast packet is taken from its queue, which intake checks
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_admit.v" -match "*hdr_beam*"

// The mark of a packet is read by the statistics events of the record engine, which
// do not exist yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_enq.v" -match "*pk_marked*"

// Flag events come at most once per host command, far below the FIFO depth (the
// checker asserts no overflow), and no FIFO level is needed
lint_off -rule PINCONNECTEMPTY -file "*rtl/mtm_admit.v" -match "*s_ready*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/mtm_admit.v" -match "*count*"

// The drop events of admit are read by the statistics unit, which is wired in separately
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_top.v" -match "*admit_ev_*"

`verilator_config

// The beam of a unicast packet is taken from its queue, which intake checks
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_admit.v" -match "*hdr_beam*"

// qman issues a flag change only while qf_room is high, so the flag FIFO never refuses
// one (the checkers assert the rule and no overflow)
lint_off -rule PINCONNECTEMPTY -file "*rtl/mtm_admit.v" -match "*s_ready*"

// The other FIFOs are read by their valid alone and need no level
lint_off -rule PINCONNECTEMPTY -file "*rtl/mtm_admit.v" -match "*count*"

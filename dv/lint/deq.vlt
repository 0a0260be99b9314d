`verilator_config

// Read only by the bound checker, which compares them with the tracker, the copy length
// and the stage ends of aborted copies
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_deq.v" -match "*'rr_rsp_length'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_deq.v" -match "*'m_axi_rlast'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_deq.v" -match "*'rec_s_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_deq.v" -match "*'pend_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_deq.v" -match "*'rec_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_deq.v" -match "*'track_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_deq.v" -match "*'abort_s_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_deq.v" -match "*'abort_m_valid'*"

// Every read uses ARID 0, so responses come back in order and RID carries nothing
lint_off -rule UNUSEDSIGNAL -file "*rtl/mtm_deq.v" -match "*'m_axi_rid'*"

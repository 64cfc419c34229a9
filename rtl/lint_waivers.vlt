`verilator_config

// The monitors count parity from the parity word index, so nothing takes the last-word flag
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/cgf_core.v" -match "*rxa_par_last*"

// A reset synchronizer shifts the same flops that drive the asynchronous resets downstream
lint_off -rule SYNCASYNCNET -file "*rtl/lib/cgf_rst_sync.v"

// APB4 protection is ignored by the register file, and the byte address is word aligned
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/cgf_csr.v" -match "*pprot*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/cgf_csr.v" -match "*paddr*"

// The reset request chains drive the resets of both domains from their own flops
lint_off -rule SYNCASYNCNET -file "*rtl/csr/cgf_csr_rst.v"

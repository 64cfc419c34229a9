`verilator_config

// The solver result stream is for the reverting unit, which is not built yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/cgf_term_top.v" -match "*itr_res_*"

// The block number is for the mode change logic and the last-word flag for the monitors, neither built yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/cgf_term_top.v" -match "*rxa_info_blk*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/cgf_term_top.v" -match "*rxa_par_last*"

// A reset synchronizer shifts the same flops that drive the asynchronous resets downstream
lint_off -rule SYNCASYNCNET -file "*rtl/lib/cgf_rst_sync.v"

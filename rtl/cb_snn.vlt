`verilator_config
// STEP_BUDGET travels in the live settings for completeness, but only the register block's
// counters compare against it, and they use their own copy.
lint_off -rule UNUSEDSIGNAL -file "*cb_cfg_if.sv" -match "*'glob'*"

// Descriptor lane fields are sized for four pooling lanes, so the small configuration leaves
// the upper two unused.
lint_off -rule UNUSEDSIGNAL -file "*cb_desc_if.sv" -match "*'free_count'*"

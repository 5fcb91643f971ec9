// Lint waivers of the shared companion-block primitives; each with its reason.
`verilator_config

// The raw reset is sampled as data only in the synchronizer's assertion,
// in its disable iff clause; no logic uses it as data.
lint_off -rule SYNCASYNCNET -file "*/cmn_rst_sync.sv" -match "*rst_ni*"

// The synchronizer's last stage is the domain's reset (asynchronous use)
// and each stage is data to the next (synchronous use): that is its purpose.
lint_off -rule SYNCASYNCNET -file "*/cmn_rst_sync.sv" -match "*chain_q*"

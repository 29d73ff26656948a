// Lint waivers for lmt_dl and lmt_ul
`verilator_config

// The bound checkers qualify their assertions with disable iff (!rst_n), a
// synchronous use of the asynchronous reset that never reaches a flop.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n*"

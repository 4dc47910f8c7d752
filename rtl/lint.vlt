`verilator_config

// Assertions use rst_ni in their disable clause, which Verilator counts as a synchronous use
// of the asynchronous reset. No logic samples rst_ni synchronously.
lint_off -rule SYNCASYNCNET -file "*rtl/wwk_router.sv" -match "*rst_ni*"

// With the time-code distributor removed its inputs have no load.
lint_off -rule UNUSEDSIGNAL -file "*rtl/wwk_router.sv" -match "*tc_valid_i*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/wwk_router.sv" -match "*tc_code_i*"

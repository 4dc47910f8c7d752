`verilator_config

// Assertions use rst_ni in their disable clause, which Verilator counts as a synchronous use
// of the asynchronous reset. No logic samples rst_ni synchronously.
lint_off -rule SYNCASYNCNET -file "*rtl/wwk_router.sv" -match "*rst_ni*"

// With the time-code distributor removed its inputs have no load.
lint_off -rule UNUSEDSIGNAL -file "*rtl/wwk_router.sv" -match "*tc_valid_i*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/wwk_router.sv" -match "*tc_code_i*"

// Assertions of the dual-network top level use rst_ni in their disable clause too.
lint_off -rule SYNCASYNCNET -file "*rtl/wwk_dual_net.sv" -match "*rst_ni*"

// The dual-network interface takes only the character and APB types from the router's package,
// so the router's sizes and configuration are unused in its builds.
lint_off -rule UNUSEDPARAM -file "*rtl/wwk_pkg.sv"

// The init word of the EDAC code is unused in the router's builds.
lint_off -rule UNUSEDPARAM -file "*rtl/wwk_secded_pkg.sv" -match "*HsiaoZero*"

// Assertions of the EDAC top level use rst_ni in their disable clause and reset check too.
lint_off -rule SYNCASYNCNET -file "*rtl/wwk_edac.sv" -match "*rst_ni*"

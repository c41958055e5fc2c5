`verilator_config

// every assertion is disabled by the asynchronous reset, which Verilator reports as a
// synchronous use of an asynchronous net
lint_off -rule SYNCASYNCNET

// the package holds the whole architecture, and not every build uses every constant or
// every bit of a helper function's argument
lint_off -rule UNUSEDPARAM -file "*rtl/common/jg_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/jg_pkg.sv"

// simulation models of the ASAP7 macros stand in for black boxes and are not design code
lint_off -file "*dv/models/*"

// a RAM tile carries the address and data width of the largest macro kind, and each kind
// uses only its own share of those bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/jg_ram_tile.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/jg_ram_rf_tile.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/jg_ram_1rw.sv" -match "*tile_rdata*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/jg_ram_1r1w.sv" -match "*tile_rdata*"

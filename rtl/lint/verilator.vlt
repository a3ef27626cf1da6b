`verilator_config

// Assertions disable on the asynchronous reset, which Verilator counts as a synchronous use.
lint_off -rule SYNCASYNCNET -file "*" -match "*flopped as both synchronous and async: '*rst_ni'"

// Library lists such as cf_common.f have no top and are linted whole. Lists with a top are
// linted with --top-module, where this cannot occur.
lint_off -rule MULTITOP

// Port-only declarations of the PDK macros, read for the synthesis view alone.
lint_off -file "*asap7_macros.sv"

// The common list brings the SECDED constants into every build, also those without a coder.
lint_off -rule UNUSEDPARAM -file "*cf_secded_pkg.sv"

// The package serves every build, and each build uses only part of its constants.
lint_off -rule UNUSEDPARAM -file "*cf_pkg.sv"

// Width functions take the whole configuration and read one or two of its fields.
lint_off -rule UNUSEDSIGNAL -file "*cf_pkg.sv" -match "*function variable*'cfg'*"

// The synchronized reset is the asynchronous reset of the slice and disables assertions.
lint_off -rule SYNCASYNCNET -file "*cf_reset_sync.sv"

// Random fill of a powered-down region is drawn in whole 32-bit words.
lint_off -rule UNUSEDSIGNAL -file "*cf_ram_1rw.sv" -match "*function variable*'word'*"

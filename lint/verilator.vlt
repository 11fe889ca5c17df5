`verilator_config

// The assertion macros disable on !rst_ni, which Verilator counts as a
// synchronous use of the asynchronous reset. No logic samples rst_ni.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni'*"

// The package serves every unit and the testbenches, so a build that leaves
// some of its constants unused is expected.
lint_off -rule UNUSEDPARAM -file "*rtl/pbm_pkg.sv"

// Struct fields named queue come from the package. Verilator renames symbols
// that clash with C++ words, so the name is harmless.
lint_off -rule SYMRSVDWORD -file "*" -match "*'queue'*"

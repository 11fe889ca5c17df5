`verilator_config

// Waive the data use of rst_ni. Besides resetting the flops, it gates the
// ready outputs (s_axis_tready_o, deq_ready_o, m_axi_rready_o and
// m_axi_bready_o), because the ports must refuse transfers during reset.
// The integrator releases rst_ni synchronously to clk_i, and the SDC times
// both uses. The assertion macros also disable on !rst_ni.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni'*"

// The package serves every unit and the testbenches, so a build that leaves
// some of its constants unused is expected.
lint_off -rule UNUSEDPARAM -file "*rtl/pbm_pkg.sv"

// Struct fields named queue come from the package. Verilator renames symbols
// that clash with C++ words, so the name is harmless.
lint_off -rule SYMRSVDWORD -file "*" -match "*'queue'*"

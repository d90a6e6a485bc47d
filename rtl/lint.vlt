`verilator_config
// Lint waivers for the whole design, one rule a line, each with its
// reason. No waiver goes into the RTL itself.

// The assertion macros (rtl/jtg_assert.svh) read the asynchronous reset in
// "disable iff" on the clock edge, which the linter reports as a synchronous
// use of rst_ni. The reset only switches the checks off there.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'"

// The packages hold the constants of the whole block; a configuration or a
// unit that imports one reads only some of them.
lint_off -rule UNUSEDPARAM -file "*/jtg_*pkg.sv"

// The same for the synchronized reset, which the blocks take as an
// asynchronous clear and the assertions read in "disable iff".
lint_off -rule SYNCASYNCNET -file "*" -match "*u_reset_sync.second_q'"

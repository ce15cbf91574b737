`verilator_config

// The clock gate model is a latch by design. It stands in for the library
// ICG cell, and its enable must be held through the high phase of clk_in.
lint_off -rule LATCH -file "*common/cd_clk_gate.v"

// The include files hold the localparams for the whole design, and every
// unit uses only some of them.
lint_off -rule UNUSEDPARAM -file "*/include/*.vh" -match "Parameter is not used*"


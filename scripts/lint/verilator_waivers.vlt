`verilator_config

// The clock gate model is a latch by design. It stands in for the library
// ICG cell, and its enable must be held through the high phase of clk_in.
lint_off -rule LATCH -file "*common/cd_clk_gate.v"

// The include files hold the localparams for the whole design, and every
// unit uses only some of them.
lint_off -rule UNUSEDPARAM -file "*/include/*.vh" -match "Parameter is not used*"

// The run-time width change is built in cd_rtx and cd_pwr but not yet in
// cd_lan, cd_pck, cd_upk and cd_trn, so three of its outputs have no
// receiver in cd_top. This waiver goes when the receivers exist.
lint_off -rule PINCONNECTEMPTY -file "*top/cd_top.v" -match "*rtx_lan_width*"
lint_off -rule PINCONNECTEMPTY -file "*top/cd_top.v" -match "*rtx_trn_wlm_done*"
lint_off -rule PINCONNECTEMPTY -file "*top/cd_top.v" -match "*pwr_trn_width*"

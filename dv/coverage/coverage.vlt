`verilator_config

// Only the RTL is measured. Testbench files all begin with tb_, and the checkers
// are assertions, not logic.
coverage_off -file "*/tb_*"
coverage_off -file "*_chk.sv"

# Canonicalize step: give a shared module the name of its block
if {[info exists ::env(CD_SYN_BLOCK)] && $::env(CD_SYN_BLOCK) ne "" &&
    $::env(CD_SYN_BLOCK) ne $::env(DESIGN_NAME)} {
  yosys rename $::env(DESIGN_NAME) $::env(CD_SYN_BLOCK)
}

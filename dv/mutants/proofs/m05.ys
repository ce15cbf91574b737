# m05 writes 0 for ST_ON: sequential equivalence of the whole module
read_slang -F {gold}/rtl/cd_pwr/cd_pwr.f -F {gold}/rtl/common/cd_common.f --top cd_pwr_stby
hierarchy -top cd_pwr_stby
proc; flatten; opt_clean; memory_map; opt -full; clean
rename -top gold
design -stash gold
read_slang -F {gate}/rtl/cd_pwr/cd_pwr.f -F {gate}/rtl/common/cd_common.f --top cd_pwr_stby
hierarchy -top cd_pwr_stby
proc; flatten; opt_clean; memory_map; opt -full; clean
rename -top gate
design -stash gate
script {gold}/dv/mutants/proofs/equiv_tail.ys

# m31 writes 0 for WST_HDR: sequential equivalence of the whole module
read_slang -F {gold}/rtl/cd_axm/cd_axm.f -F {gold}/rtl/common/cd_common.f --top cd_axm_wr
hierarchy -top cd_axm_wr
proc; flatten; opt_clean; memory_map; opt -full; clean
rename -top gold
design -stash gold
read_slang -F {gate}/rtl/cd_axm/cd_axm.f -F {gate}/rtl/common/cd_common.f --top cd_axm_wr
hierarchy -top cd_axm_wr
proc; flatten; opt_clean; memory_map; opt -full; clean
rename -top gate
design -stash gate
script {gold}/dv/mutants/proofs/equiv_tail.ys

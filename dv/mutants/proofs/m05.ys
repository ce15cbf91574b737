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
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 4
equiv_induct -seq 4
equiv_status -assert

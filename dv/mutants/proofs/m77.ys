# m77 builds the one-hot far lane from a constant one bit narrower. Its
# context widens the constant to LANES bits before the shift, so the logic
# is unchanged. Registers are matched by name, so a combinational proof of
# every matched point covers the whole module.
read_slang -F {gold}/rtl/cd_trn/cd_trn.f -F {gold}/rtl/common/cd_common.f --top cd_trn
hierarchy -top cd_trn
proc; flatten; opt_clean; memory_map; opt -full; clean
rename -top gold
design -stash gold
read_slang -F {gate}/rtl/cd_trn/cd_trn.f -F {gate}/rtl/common/cd_common.f --top cd_trn
hierarchy -top cd_trn
proc; flatten; opt_clean; memory_map; opt -full; clean
rename -top gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_struct
equiv_simple
equiv_induct
equiv_status -assert

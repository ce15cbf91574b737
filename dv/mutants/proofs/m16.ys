# m16 gives the strobe side RAM of cd_axs_wstage 17 words behind its 4-bit
# address. We prove the RAM wrapper at that depth and address width equivalent
# to the 16-word one, because the extra word can never be addressed. Every bit
# column of the wrapper is written and read under the same enable and address,
# so 8 bits stand for the instance's 512 and keep the proof under a second.
read_slang -F {gold}/rtl/common/cd_common.f --top cd_ram_1r1w -G DEPTH=16 -G WIDTH=8 -G ADDR_W=4
hierarchy -top cd_ram_1r1w
proc; flatten; opt_clean; memory_map; opt -full; clean; splitnets
rename -top gold
design -stash gold
read_slang -F {gate}/rtl/common/cd_common.f --top cd_ram_1r1w -G DEPTH=17 -G WIDTH=8 -G ADDR_W=4
hierarchy -top cd_ram_1r1w
proc; flatten; opt_clean; memory_map; opt -full; clean; splitnets
rename -top gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert

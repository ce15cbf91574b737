# m51 resets the partner's spare flag to 1 instead of 0. The flag is read only
# in REQ while prt_req_have is set, and prt_req_have is cleared by reset and
# set only together with a new flag, so the reset value is never read. The
# flag is left unmatched, every other signal must agree, and the flags must
# agree while a request is held. Temporal induction from reset proves it.
# The flags' combinational fan-out up to the next register differs while no
# request is held, so it is not compared; no output lies in it. Out-of-range
# selects and x constants read as zero on both sides, so the solver cannot
# give the two versions different values for them.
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
equiv_make -make_assert -inames -blacklist {gold}/dv/mutants/proofs/m51_blacklist.txt gold gate equiv
select -assert-count 3 equiv/w:prt_req_have_gold equiv/w:prt_spare_gold equiv/w:prt_spare_gate
select -set spare_cone equiv/w:prt_spare_gold equiv/w:prt_spare_gate %co*:-$adff,$adffe,$dff,$dffe,$aldff,$sdff,$sdffe,$dffsr
select -assert-none @spare_cone equiv/o:* %i
delete @spare_cone equiv/t:$assert %i
expose equiv/w:prt_req_have_gold equiv/w:prt_spare_gold equiv/w:prt_spare_gate
read_verilog -sv -formal {gold}/dv/mutants/proofs/m51_check.sv
hierarchy -check -top m51_check
proc
flatten
setundef -undriven -anyseq
chtype -map $shiftx $shift
setundef -zero
async2sync
opt -fast
sat -tempinduct -prove-asserts -set-init-zero -set-at 1 u_equiv.lrst_n 0 -seq 1 -maxsteps 12 -verify

# m21 widens the AW queue of cd_axm_wr from 93 to 94 bits. The payload is the
# 93-bit awq_in_data, so the extra bit is written 0 and never read. We prove
# the queue at both widths equivalent on the 93 bits that leave it.
read_slang {gold}/dv/mutants/proofs/m21_queue.sv -F {gold}/rtl/common/cd_common.f --top m21_queue -G WIDTH=93
hierarchy -top m21_queue
proc; flatten; opt_clean; memory_map; opt -full; clean; splitnets
rename -top gold
design -stash gold
read_slang {gold}/dv/mutants/proofs/m21_queue.sv -F {gold}/rtl/common/cd_common.f --top m21_queue -G WIDTH=94
hierarchy -top m21_queue
proc; flatten; opt_clean; memory_map; opt -full; clean; splitnets
rename -top gate
design -stash gate
script {gold}/dv/mutants/proofs/equiv_tail.ys

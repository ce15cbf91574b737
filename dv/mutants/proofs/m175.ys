# m175 lets the raw receive queue take a beat whenever fewer than 16 words are
# stored, without counting the word held at the head. The two versions differ
# only with 15 words stored behind a held head. Part one proves by induction
# from reset that cd_stm_raw never has 16 words in the queue, because the
# two-entry status FIFO lets at most two flits (eight beats) in.
# Part two proves that both versions of cd_stm_rawq compute the same
# rawq_in_ready from every state with fewer than 16 words, and part three that
# they are the same circuit once rawq_in_ready is cut and made an input. So the
# mutant follows the product cycle for cycle. The RAM models are read without
# their simulation-only scrambling.
read_slang -F {gold}/rtl/cd_stm/cd_stm.f -F {gold}/rtl/common/cd_common.f -D SYNTHESIS --top cd_stm_raw
hierarchy -top cd_stm_raw
proc; flatten; opt_clean; memory_map; opt -full; clean
expose w:u_rx_fifo.rawq_stored w:u_rx_fifo.rawq_head w:u_rx_stat.fifo_count w:u_rx_stat.fifo_full w:u_rx_stat.fifo_empty w:rrx_in_beat w:rrx_out_beat
read_verilog -sv -formal {gold}/dv/mutants/proofs/m175_raw.sv
hierarchy -check -top m175_raw
proc
flatten
setundef -undriven -anyseq
chtype -map $shiftx $shift
setundef -zero
async2sync
opt -fast
sat -tempinduct -prove-asserts -set-init-zero -set-at 1 u_raw.lrst_n 0 -seq 1 -maxsteps 12 -verify

# Part two
design -reset
read_slang -F {gold}/rtl/cd_stm/cd_stm.f -F {gold}/rtl/common/cd_common.f -D SYNTHESIS --top cd_stm_rawq
hierarchy -top cd_stm_rawq
proc; flatten; opt_clean; memory_map; opt_dff; opt_clean
dffunmap; expose -evert-dff
delete -port o:* o:rawq_in_ready %d
opt_clean
rename -top gold
design -stash gold
read_slang -F {gate}/rtl/cd_stm/cd_stm.f -F {gate}/rtl/common/cd_common.f -D SYNTHESIS --top cd_stm_rawq
hierarchy -top cd_stm_rawq
proc; flatten; opt_clean; memory_map; opt_dff; opt_clean
dffunmap; expose -evert-dff
delete -port o:* o:rawq_in_ready %d
opt_clean
rename -top gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
read_verilog -sv -formal {gold}/dv/mutants/proofs/m175_queue.sv
hierarchy -check -top m175_queue
proc
flatten
chformal -lower
setundef -undriven -anyseq
opt -fast
sat -prove-asserts -set-assumes -verify

# Part three
design -reset
read_slang -F {gold}/rtl/cd_stm/cd_stm.f -F {gold}/rtl/common/cd_common.f -D SYNTHESIS --top cd_stm_rawq
hierarchy -top cd_stm_rawq
proc; flatten; opt_clean; memory_map; opt_dff; opt_clean
dffunmap; expose -evert-dff
expose -cut w:rawq_in_ready
delete -port o:rawq_in_ready
rename -top gold
design -stash gold
read_slang -F {gate}/rtl/cd_stm/cd_stm.f -F {gate}/rtl/common/cd_common.f -D SYNTHESIS --top cd_stm_rawq
hierarchy -top cd_stm_rawq
proc; flatten; opt_clean; memory_map; opt_dff; opt_clean
dffunmap; expose -evert-dff
expose -cut w:rawq_in_ready
delete -port o:rawq_in_ready
rename -top gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
opt -full
sat -prove-asserts -verify

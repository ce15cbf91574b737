[tasks]
acc
sym0
sym1
sym2
sym3
sym4
sym5
sym6
sym7

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
acc: read_slang -D FORMAL -I rtl/cd_fec rtl/cd_fec/cd_fec_syn.v cd_fec_syn_fv.sv --top cd_fec_syn_fv -G POS=-1
sym0: read_slang -D FORMAL -I rtl/cd_fec rtl/cd_fec/cd_fec_syn.v cd_fec_syn_fv.sv --top cd_fec_syn_fv -G POS=0
sym1: read_slang -D FORMAL -I rtl/cd_fec rtl/cd_fec/cd_fec_syn.v cd_fec_syn_fv.sv --top cd_fec_syn_fv -G POS=1
sym2: read_slang -D FORMAL -I rtl/cd_fec rtl/cd_fec/cd_fec_syn.v cd_fec_syn_fv.sv --top cd_fec_syn_fv -G POS=2
sym3: read_slang -D FORMAL -I rtl/cd_fec rtl/cd_fec/cd_fec_syn.v cd_fec_syn_fv.sv --top cd_fec_syn_fv -G POS=3
sym4: read_slang -D FORMAL -I rtl/cd_fec rtl/cd_fec/cd_fec_syn.v cd_fec_syn_fv.sv --top cd_fec_syn_fv -G POS=4
sym5: read_slang -D FORMAL -I rtl/cd_fec rtl/cd_fec/cd_fec_syn.v cd_fec_syn_fv.sv --top cd_fec_syn_fv -G POS=5
sym6: read_slang -D FORMAL -I rtl/cd_fec rtl/cd_fec/cd_fec_syn.v cd_fec_syn_fv.sv --top cd_fec_syn_fv -G POS=6
sym7: read_slang -D FORMAL -I rtl/cd_fec rtl/cd_fec/cd_fec_syn.v cd_fec_syn_fv.sv --top cd_fec_syn_fv -G POS=7
prep -top cd_fec_syn_fv
memory_map
flatten
opt -full

[files]
rtl/cd_fec ../../rtl/cd_fec
cd_fv_defs.svh
cd_fec_syn_fv.sv

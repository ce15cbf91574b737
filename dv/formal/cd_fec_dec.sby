[tasks]
low_code code low
high_code code high
low_fix fix low
high_fix fix high

[options]
mode prove
depth 4
code: depth 2

[engines]
smtbmc yices

[script]
low: read_slang -D FORMAL -I rtl/include -I rtl/cd_fec rtl/cd_fec/cd_fec_syn.v rtl/cd_fec/cd_fec_par.v rtl/cd_fec/cd_fec_dec.v rtl/cd_fec/cd_fec_fix.v cd_fec_dec_fv.sv --top cd_fec_dec_fv -G HIGH=0
high: read_slang -D FORMAL -I rtl/include -I rtl/cd_fec rtl/cd_fec/cd_fec_syn.v rtl/cd_fec/cd_fec_par.v rtl/cd_fec/cd_fec_dec.v rtl/cd_fec/cd_fec_fix.v cd_fec_dec_fv.sv --top cd_fec_dec_fv -G HIGH=1
prep -top cd_fec_dec_fv
memory_map
code: select -set keep */a_sent_syndrome */a_example_parity
code: chformal -assert -remove t:$check @keep %d
fix: chformal -assert2assume */a_sent_syndrome */a_error_syndrome

[files]
rtl/include ../../rtl/include
rtl/cd_fec ../../rtl/cd_fec
cd_fv_defs.svh
cd_fec_dec_fv.sv

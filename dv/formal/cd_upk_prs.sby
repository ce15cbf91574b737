[tasks]
prove

[options]
prove: mode prove
prove: depth 3

[engines]
prove: smtbmc yices

[script]
read_slang -D FORMAL -I rtl/include -I rtl/cd_upk/include rtl/cd_upk/cd_upk_hdr.v rtl/cd_upk/cd_upk_prs.v cd_upk_prs_fv.sv --top cd_upk_prs_fv
prep -top cd_upk_prs_fv
memory_map

[files]
rtl/include ../../rtl/include
rtl/cd_upk ../../rtl/cd_upk
cd_upk_prs_fv.sv

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL -F rtl/common/cd_common.f rtl/cd_pwr/cd_pwr_qch.v cd_pwr_qch_fv.sv --top cd_pwr_qch_fv
prep -top cd_pwr_qch_fv
memory_map

[files]
rtl/common ../../rtl/common
rtl/cd_pwr ../../rtl/cd_pwr
rtl/include ../../rtl/include
cd_fv_defs.svh
cd_pwr_qch_fv.sv

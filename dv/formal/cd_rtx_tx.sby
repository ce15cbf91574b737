[tasks]
x16
any_rhythm
cover

[options]
x16: mode prove
x16: depth 8
any_rhythm: mode bmc
any_rhythm: depth 16
cover: mode cover
cover: depth 8

[engines]
x16: smtbmc yices
any_rhythm: abc bmc3
cover: smtbmc yices

[script]
x16: read_slang -D FORMAL -D CD_FV_X16 -F rtl/cd_rtx/cd_rtx.f rtl/common/cd_ram_1r1w.v cd_rtx_tx_fv.sv --top cd_rtx_tx_fv
~x16: read_slang -D FORMAL -F rtl/cd_rtx/cd_rtx.f rtl/common/cd_ram_1r1w.v cd_rtx_tx_fv.sv --top cd_rtx_tx_fv
prep -top cd_rtx_tx_fv
memory_map
opt -fast
splitcells
splitnets
opt_clean

[files]
rtl/cd_rtx ../../rtl/cd_rtx
rtl/common ../../rtl/common
rtl/include ../../rtl/include
cd_fv_defs.svh
cd_rtx_tx_fv.sv

[tasks]
a1
a2
cover
clocked

[options]
a1: mode prove
a2: mode bmc
a2: depth 28
clocked: mode bmc
clocked: depth 40
cover: mode cover
cover: depth 40
multiclock on

[engines]
a1: abc pdr
a2: abc bmc3
clocked: abc bmc3
cover: smtbmc yices

[script]
a1: read_slang -D FORMAL -F rtl/common/cd_common.f cd_async_fifo_fv.sv --top cd_async_fifo_fv -G ADDR_W=1
a2: read_slang -D FORMAL -F rtl/common/cd_common.f cd_async_fifo_fv.sv --top cd_async_fifo_fv -G ADDR_W=2
cover: read_slang -D FORMAL -F rtl/common/cd_common.f cd_async_fifo_fv.sv --top cd_async_fifo_fv -G ADDR_W=2
clocked: read_slang -D FORMAL -F rtl/common/cd_common.f cd_async_fifo_fv.sv --top cd_async_fifo_fv -G ADDR_W=1 -G CROSS_RESET_CLOCKED=1
prep -top cd_async_fifo_fv
memory_map

[files]
rtl/common ../../rtl/common
rtl/include ../../rtl/include
cd_async_fifo_fv.sv

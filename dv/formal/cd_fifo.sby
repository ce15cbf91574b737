[tasks]
d1
d3
d4
cover

[options]
d1: mode prove
d3: mode prove
d4: mode prove
cover: mode cover
cover: depth 12

[engines]
d1: abc pdr
d3: abc pdr
d4: abc pdr
cover: smtbmc yices

[script]
d1: read_slang -D FORMAL -F rtl/common/cd_common.f cd_fifo_fv.sv --top cd_fifo_fv -G DEPTH=1
d3: read_slang -D FORMAL -F rtl/common/cd_common.f cd_fifo_fv.sv --top cd_fifo_fv -G DEPTH=3
d4: read_slang -D FORMAL -F rtl/common/cd_common.f cd_fifo_fv.sv --top cd_fifo_fv -G DEPTH=4
cover: read_slang -D FORMAL -F rtl/common/cd_common.f cd_fifo_fv.sv --top cd_fifo_fv -G DEPTH=3
prep -top cd_fifo_fv
memory_map

[files]
rtl/common ../../rtl/common
rtl/include ../../rtl/include
cd_fifo_fv.sv

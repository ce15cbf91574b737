-F ../../../rtl/common/cd_common.f
../../../rtl/common/cd_ram_1r1w_tiles.v
../../../rtl/common/models/cd_regfile_model.v
../../../rtl/common/models/fakeregfile_32x46.v
../../../rtl/common/models/fakeregfile_64x64.v
../../../rtl/common/models/fakeregfile_128x64.v
../../../rtl/common/cd_sync_chk.sv
../../../rtl/common/cd_rst_sync_chk.sv
../../../rtl/common/cd_rst_sync_hold_chk.sv
../../../rtl/common/cd_clk_gate_chk.sv
../../../rtl/common/cd_fifo_chk.sv
../../../rtl/common/cd_async_fifo_chk.sv
../../../rtl/common/cd_ram_1r1w_chk.sv
tb_cd_fifo.sv
tb_cd_async_fifo.sv
tb_cd_ram_1r1w.sv
tb_cd_sync.sv
tb_cd_rst_sync_hold.sv
tb_common.sv

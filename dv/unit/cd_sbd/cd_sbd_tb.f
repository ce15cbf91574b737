-F ../../../rtl/cd_sbd/cd_sbd.f
../../../rtl/common/cd_sync.v
../../../rtl/common/cd_rst_sync.v
../../../rtl/common/cd_fifo.v
../../../rtl/common/cd_async_fifo.v
../../../rtl/common/cd_sync_chk.sv
../../../rtl/common/cd_rst_sync_chk.sv
../../../rtl/common/cd_fifo_chk.sv
../../../rtl/common/cd_async_fifo_chk.sv
../../../rtl/cd_sbd/cd_sbd_chk.sv
tb_cd_sbd.sv

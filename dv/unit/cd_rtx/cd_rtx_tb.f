-F ../../../rtl/cd_rtx/cd_rtx.f
../../../rtl/common/cd_ram_1r1w.v
../../../rtl/cd_rtx/cd_rtx_chk.sv
tb_cd_rtx_crc.sv
tb_cd_rtx_nak.sv
tb_cd_rtx_fec.sv
tb_cd_rtx.sv
cd_rtx_zlib.c
-LDFLAGS -lz

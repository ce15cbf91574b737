-F ../../../rtl/cd_fec/cd_fec.f
../../../rtl/common/cd_ram_1r1w.v
../../../rtl/cd_fec/cd_fec_chk.sv
tb_cd_fec_tx.sv
tb_cd_fec.sv

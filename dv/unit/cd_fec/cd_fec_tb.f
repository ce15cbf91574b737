-F ../../../rtl/cd_fec/cd_fec.f
../../../rtl/cd_fec/cd_fec_chk.sv
tb_cd_fec_tx.sv
tb_cd_fec.sv

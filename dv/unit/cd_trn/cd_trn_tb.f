-F ../../../rtl/cd_trn/cd_trn.f
../../../rtl/common/cd_fifo.v
../../../rtl/cd_trn/cd_trn_chk.sv
tb_cd_trn_sb.sv
tb_cd_trn_die.sv
tb_cd_trn.sv

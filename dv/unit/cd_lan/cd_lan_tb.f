-F ../../../rtl/cd_lan/cd_lan.f
-F ../../../rtl/cd_trn/cd_trn.f
../../../rtl/common/cd_fifo.v
../../../rtl/common/cd_clk_gate.v
../../../rtl/cd_lan/cd_lan_chk.sv
../../../rtl/cd_trn/cd_trn_chk.sv
tb_cd_lan_die.sv
tb_cd_lan_wire.sv
tb_cd_lan_sb.sv
tb_cd_lan_mon.sv
tb_cd_lan_dsk.sv
tb_cd_lan_inj.sv
tb_cd_lan_lock.sv
tb_cd_lan.sv

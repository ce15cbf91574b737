-F ../../../rtl/cd_reg/cd_reg.f
../../../rtl/common/cd_sync.v
../../../rtl/common/cd_rst_sync.v
../../../rtl/common/cd_clk_gate.v
../../../rtl/common/cd_sync_chk.sv
../../../rtl/common/cd_rst_sync_chk.sv
../../../rtl/cd_reg/cd_reg_chk.sv
tb_cd_reg.sv

-F ../../../rtl/cd_pwr/cd_pwr.f
../../../rtl/common/cd_sync.v
../../../rtl/common/cd_rst_sync.v
../../../rtl/common/cd_rst_sync_hold.v
../../../rtl/common/cd_fifo.v
../../../rtl/common/cd_clk_gate.v
../../../rtl/common/cd_sync_chk.sv
../../../rtl/common/cd_rst_sync_chk.sv
../../../rtl/common/cd_rst_sync_hold_chk.sv
../../../rtl/common/cd_fifo_chk.sv
../../../rtl/common/cd_clk_gate_chk.sv
../../../rtl/cd_pwr/cd_pwr_chk.sv
tb_cd_pwr_mon.sv
tb_cd_pwr_die.sv
tb_cd_pwr_wpol.sv
tb_cd_pwr.sv

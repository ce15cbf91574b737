-F ../../../rtl/cd_upk/cd_upk.f
../../../rtl/common/cd_ram_1r1w.v
../../../rtl/cd_upk/cd_upk_chk.sv
tb_cd_upk.sv

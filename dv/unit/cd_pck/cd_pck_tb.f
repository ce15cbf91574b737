-F ../../../rtl/cd_pck/cd_pck.f
-F ../../../rtl/cd_crd/cd_crd.f
../../../rtl/cd_pck/cd_pck_chk.sv
../../../rtl/cd_crd/cd_crd_chk.sv
tb_cd_pck.sv

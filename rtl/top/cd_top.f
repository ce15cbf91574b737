+incdir+../include
-F ../common/cd_common.f
-F ../cd_axs/cd_axs.f
-F ../cd_axm/cd_axm.f
-F ../cd_stm/cd_stm.f
-F ../cd_pck/cd_pck.f
-F ../cd_upk/cd_upk.f
-F ../cd_crd/cd_crd.f
-F ../cd_rtx/cd_rtx.f
-F ../cd_fec/cd_fec.f
-F ../cd_lan/cd_lan.f
-F ../cd_trn/cd_trn.f
-F ../cd_sbd/cd_sbd.f
-F ../cd_pwr/cd_pwr.f
-F ../cd_reg/cd_reg.f
cd_top.v

+incdir+../include
cd_axm_xmon.v
cd_axm_rd.v
cd_axm_rstage.v
cd_axm_wr.v
cd_axm_b.v
cd_axm.v

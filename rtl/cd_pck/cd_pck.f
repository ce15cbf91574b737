+incdir+../include
cd_pck_wrr.v
cd_pck_flit.v
cd_pck.v

+incdir+../include
cd_crd.v

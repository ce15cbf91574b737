+incdir+../include
cd_trn.v

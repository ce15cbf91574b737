+incdir+../include
cd_trn.v
cd_trn_wch.v

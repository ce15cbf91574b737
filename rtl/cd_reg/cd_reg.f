+incdir+../include
cd_reg_xfer.v
cd_reg_link.v
cd_reg.v

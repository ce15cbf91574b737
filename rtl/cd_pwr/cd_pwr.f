+incdir+../include
cd_pwr_lane.v
cd_pwr_stby.v
cd_pwr_wpol.v
cd_pwr_slp.v
cd_pwr_qch.v
cd_pwr.v

+incdir+../include
cd_axs_idlist.v
cd_axs_rd.v
cd_axs_wstage.v
cd_axs_wr.v
cd_axs.v

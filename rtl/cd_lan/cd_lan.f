+incdir+../include
cd_lan_ks.v
cd_lan_tx.v
cd_lan_rx_lane.v
cd_lan_rx_map.v
cd_lan_rx.v
cd_lan.v

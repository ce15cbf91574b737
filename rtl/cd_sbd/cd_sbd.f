+incdir+../include
cd_sbd_crc.v
cd_sbd_tx.v
cd_sbd_rx.v
cd_sbd.v

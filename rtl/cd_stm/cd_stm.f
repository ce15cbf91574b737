+incdir+../include
cd_stm_rawq.v
cd_stm_tx.v
cd_stm_rx.v
cd_stm_raw.v
cd_stm.v

+incdir+../include
+incdir+.
cd_rtx_crc.v
cd_rtx_tx.v
cd_rtx_rx.v
cd_rtx.v

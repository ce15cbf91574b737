+incdir+../include
+incdir+.
cd_fec_syn.v
cd_fec_syn_beat.v
cd_fec_par.v
cd_fec_dec.v
cd_fec_fix.v
cd_fec_tx.v
cd_fec_rx.v
cd_fec.v

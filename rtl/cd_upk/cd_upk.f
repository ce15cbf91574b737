+incdir+../include
+incdir+include
cd_upk_hdr.v
cd_upk_prs.v
cd_upk_buf.v
cd_upk_rdr.v
cd_upk_bq.v
cd_upk.v

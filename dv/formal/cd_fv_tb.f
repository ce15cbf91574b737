-F ../../rtl/common/cd_common.f
-F ../../rtl/cd_crd/cd_crd.f
-F ../../rtl/cd_rtx/cd_rtx.f
+incdir+.
cd_fifo_fv.sv
cd_async_fifo_fv.sv
cd_crd_fv.sv
cd_rtx_tx_fv.sv
cd_fv_tb.sv

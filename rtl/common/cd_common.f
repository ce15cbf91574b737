+incdir+../include
cd_sync.v
cd_rst_sync.v
cd_rst_sync_hold.v
cd_clk_gate.v
cd_fifo.v
cd_async_fifo.v
cd_ram_1r1w.v
cd_seg_stage.v
cd_msg_build.v

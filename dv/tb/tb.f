-F ../../rtl/top/cd_top.f
+incdir+../../rtl/include
+incdir+.
../../rtl/common/cd_sync_chk.sv
../../rtl/common/cd_rst_sync_chk.sv
../../rtl/common/cd_rst_sync_hold_chk.sv
../../rtl/common/cd_clk_gate_chk.sv
../../rtl/common/cd_fifo_chk.sv
../../rtl/common/cd_async_fifo_chk.sv
../../rtl/common/cd_ram_1r1w_chk.sv
../../rtl/common/cd_seg_stage_chk.sv
../../rtl/common/cd_msg_build_chk.sv
../../rtl/cd_axs/cd_axs_chk.sv
../../rtl/cd_axm/cd_axm_chk.sv
../../rtl/cd_stm/cd_stm_chk.sv
../../rtl/cd_pck/cd_pck_chk.sv
../../rtl/cd_upk/cd_upk_chk.sv
../../rtl/cd_crd/cd_crd_chk.sv
../../rtl/cd_rtx/cd_rtx_chk.sv
../../rtl/cd_fec/cd_fec_chk.sv
../../rtl/cd_lan/cd_lan_chk.sv
../../rtl/cd_trn/cd_trn_chk.sv
../../rtl/cd_sbd/cd_sbd_chk.sv
../../rtl/cd_pwr/cd_pwr_chk.sv
../../rtl/cd_reg/cd_reg_chk.sv
tb_crc.c
tb_regs.c
tb_rs.c
tb_pkg.sv
tb_phy_pwr.sv
tb_lane_mon.sv
tb_lane_model.sv
tb_sb_wire.sv
tb_apb.sv
tb_qch.sv
tb_axi_mgr.sv
tb_axi_mem.sv
tb_axi_ref.sv
tb_axis_src.sv
tb_axis_sink.sv
tb_axis_ref.sv
tb_flit_src.sv
tb_flit_sink.sv
tb_flit_ref.sv
tb_die.sv
tb_top.sv

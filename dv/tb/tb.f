-F ../../rtl/top/cd_top.f
+incdir+../../rtl/include
+incdir+.
tb_crc.c
tb_regs.c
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

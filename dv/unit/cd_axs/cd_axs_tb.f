-F ../../../rtl/cd_axs/cd_axs.f
-F ../../../rtl/cd_axm/cd_axm.f
-F ../../../rtl/cd_stm/cd_stm.f
../../../rtl/common/cd_fifo.v
../../../rtl/common/cd_ram_1r1w.v
../../../rtl/common/cd_seg_stage.v
../../../rtl/common/cd_msg_build.v
../../../rtl/common/cd_seg_stage_chk.sv
../../../rtl/common/cd_msg_build_chk.sv
../../../rtl/cd_axs/cd_axs_chk.sv
../../../rtl/cd_axm/cd_axm_chk.sv
../../../rtl/cd_stm/cd_stm_chk.sv
tb_axi_pkg.sv
tb_link_chan.sv
tb_idlist.sv
tb_xmon.sv
../../tb/tb_axi_mem.sv
tb_stream.sv
tb_cd_axs.sv

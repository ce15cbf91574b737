+incdir+../../../rtl/include
../../../rtl/common/cd_fifo.v
../../../rtl/common/cd_ram_1r1w.v
../../../rtl/common/cd_seg_stage.v
../../../rtl/common/cd_msg_build.v
../../../rtl/common/cd_fifo_chk.sv
../../../rtl/common/cd_ram_1r1w_chk.sv
../../../rtl/common/cd_seg_stage_chk.sv
../../../rtl/common/cd_msg_build_chk.sv
../../../rtl/cd_stm/cd_stm_tx.v
tb_cd_stm.sv

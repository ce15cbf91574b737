[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL -F rtl/common/cd_common.f -F rtl/cd_reg/cd_reg.f cd_reg_fv.sv --top cd_reg_fv
prep -top cd_reg_fv
cutpoint w:u_dut.reg_cnt_rsp_valid w:u_dut.reg_cnt_rsp_data w:u_dut.reg_cnt_req_busy w:u_dut.reg_sts_valid w:u_dut.reg_sts_data w:u_dut.reg_cfg_busy
opt_clean
memory_map

[files]
rtl/common ../../rtl/common
rtl/cd_reg ../../rtl/cd_reg
rtl/include ../../rtl/include
cd_fv_defs.svh
cd_reg_fv.sv

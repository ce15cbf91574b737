[tasks]
prove
wake
cover

[options]
prove: mode prove
prove: depth 6
wake: mode bmc
wake: depth 20
cover: mode cover
cover: depth 22

[engines]
smtbmc yices

[script]
~wake: read_slang -D FORMAL -F rtl/common/cd_common.f -F rtl/cd_trn/cd_trn.f cd_trn_fv.sv --top cd_trn_fv
wake: read_slang -D FORMAL -D CD_FV_WAKE_TRAIN -F rtl/common/cd_common.f -F rtl/cd_trn/cd_trn.f cd_trn_fv.sv --top cd_trn_fv
prep -top cd_trn_fv
cutpoint w:u_dut.trn_timer w:u_dut.trn_wait w:u_dut.trn_resume_wait w:u_dut.map_lane w:u_dut.trn_lanes_ready
memory_map

[files]
rtl/common ../../rtl/common
rtl/cd_trn ../../rtl/cd_trn
rtl/include ../../rtl/include
cd_fv_defs.svh
cd_trn_fv.sv

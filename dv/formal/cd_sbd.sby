[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL -F rtl/common/cd_common.f -F rtl/cd_sbd/cd_sbd.f cd_sbd_fv.sv --top cd_sbd_fv
prep -top cd_sbd_fv
cutpoint w:u_dut.sbd_rx_valid w:u_dut.sbd_rx_frame w:u_dut.sbd_rx_abort w:u_dut.sbd_tx_ready w:u_dut.sbd_trn_in_valid w:u_dut.sbd_trn_in_msg w:u_dut.sbd_trn_out_room
memory_map

[files]
rtl/common ../../rtl/common
rtl/cd_sbd ../../rtl/cd_sbd
rtl/include ../../rtl/include
cd_fv_defs.svh
cd_sbd_fv.sv

[tasks]
tx induct
rx_base induct rx_part
rx_class0 induct rx_class rx_part
rx_class1 induct rx_class rx_part
rx_class2 induct rx_class rx_part
rx_class3 induct rx_class rx_part
rx_class4 induct rx_class rx_part
rx_limit induct rx_part
rx_sum
cover

[options]
induct: mode prove
induct: depth 1
rx_sum: mode bmc
rx_sum: depth 6
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
tx: read_slang -D FORMAL -D CD_FV_TX_ONLY -F rtl/cd_crd/cd_crd.f cd_crd_fv.sv --top cd_crd_fv
rx_part: read_slang -D FORMAL -D CD_FV_RX_ONLY -F rtl/cd_crd/cd_crd.f cd_crd_fv.sv --top cd_crd_fv
rx_sum: read_slang -D FORMAL -D CD_FV_RX_ONLY -D CD_FV_CFG_DEFAULT -F rtl/cd_crd/cd_crd.f cd_crd_fv.sv --top cd_crd_fv
cover: read_slang -D FORMAL -F rtl/cd_crd/cd_crd.f cd_crd_fv.sv --top cd_crd_fv
prep -top cd_crd_fv
rx_base: select -set keep */h_config */*.h_lent_cap */*.h_unlinked */h_pool_unlinked
rx_base: chformal -assert -remove t:$check @keep %d
rx_class0: chformal -assert2assume */h_config */*.h_lent_cap */*.h_unlinked */h_pool_unlinked
rx_class0: select -set keep */g_help?0?.h_outstanding */g_rx?0?.a_* */g_rx?0?.a_upk_limit %d
rx_class0: chformal -assert -remove t:$check @keep %d
rx_class1: chformal -assert2assume */h_config */*.h_lent_cap */*.h_unlinked */h_pool_unlinked
rx_class1: select -set keep */g_help?1?.h_outstanding */g_rx?1?.a_* */g_rx?1?.a_upk_limit %d
rx_class1: chformal -assert -remove t:$check @keep %d
rx_class2: chformal -assert2assume */h_config */*.h_lent_cap */*.h_unlinked */h_pool_unlinked
rx_class2: select -set keep */g_help?2?.h_outstanding */g_rx?2?.a_* */g_rx?2?.a_upk_limit %d
rx_class2: chformal -assert -remove t:$check @keep %d
rx_class3: chformal -assert2assume */h_config */*.h_lent_cap */*.h_unlinked */h_pool_unlinked
rx_class3: select -set keep */g_help?3?.h_outstanding */g_rx?3?.a_* */g_rx?3?.a_upk_limit %d
rx_class3: chformal -assert -remove t:$check @keep %d
rx_class4: chformal -assert2assume */h_config */*.h_lent_cap */*.h_unlinked */h_pool_unlinked
rx_class4: select -set keep */g_help?4?.h_outstanding */g_rx?4?.a_* */g_rx?4?.a_upk_limit %d
rx_class4: chformal -assert -remove t:$check @keep %d
rx_limit: chformal -assert2assume */h_config */*.h_lent_cap */*.h_unlinked */h_pool_unlinked
rx_limit: select -set keep */g_rx?*?.a_upk_limit
rx_limit: chformal -assert -remove t:$check @keep %d
rx_sum: select -set keep */a_grant_fits_buffer
rx_sum: chformal -assert -remove t:$check @keep %d
memory_map

[files]
rtl/cd_crd ../../rtl/cd_crd
rtl/include ../../rtl/include
cd_fv_defs.svh
cd_crd_fv.sv

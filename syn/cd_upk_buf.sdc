# cd_upk_buf on its own: the shared budgets of the cd_upk sub-blocks
source [file join [file dirname $::env(CD_SYN_SDC)] cd_upk_budget.sdc]

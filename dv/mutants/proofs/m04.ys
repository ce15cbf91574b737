# m04 drops bq_in_ready from trk_valid_s1. Both terms of bq_in_valid already
# contain bq_in_ready, so valid high with ready low is unsatisfiable for any
# state and input, and the two versions of the register load the same value.
read_slang -F {gold}/rtl/cd_axs/cd_axs.f -F {gold}/rtl/common/cd_common.f --top cd_axs_wr
hierarchy -top cd_axs_wr
proc
opt_clean
sat -ignore_unknown_cells -set bq_in_valid 1 -prove bq_in_ready 1 -verify cd_axs_wr

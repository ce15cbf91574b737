# m21 widens the AW queue of cd_axm_wr by one bit. The payload is the
# narrower awq_in_data concatenation, so the extra bit is written 0 and never
# read. m21.tcl takes both queue widths and the depth from the two versions
# of cd_axm_wr and proves the queues equivalent on the payload bits.
tcl {gold}/dv/mutants/proofs/m21.tcl {gold} {gate}

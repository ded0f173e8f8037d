# M09: the neighbour's guarantee that M09_region_ctrl.sby assumes
#
# The ingress with every input free. In every cycle out of reset, a request in the allocation
# register (the ingress's request output to the tracker) must hold the idle output of its region
# low. Tasks formal and product prove it by k-induction at the two sizes.

[tasks]
formal
product

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
formal: read_slang -DCHA_FORMAL_SIZE -F @GOLD_LIST@ @PROOFS@/cha_ingress_guarantee.sv --top cha_ingress_guarantee
product: read_slang -F @GOLD_LIST@ @PROOFS@/cha_ingress_guarantee.sv --top cha_ingress_guarantee
prep -top cha_ingress_guarantee
flatten
memory_map
opt -fast

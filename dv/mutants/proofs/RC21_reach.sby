# RC21: reach the accesses that read PSLVERR's flop
#
# The miter of RC21_regs.sby under the APB4 rule, in cover mode: accesses that read the error
# flop with and without an error, and one after a reset later than the first cycle. It is a file
# of its own so that no cover waits behind a proof task that ends in the expected failure.

[options]
mode cover
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -DASSUME_APB -F @GOLD_LIST@ @FAULT_FILE@ @PROOFS@/cha_rc21_regs_miter.sv --top cha_rc21_regs_miter
prep -top cha_rc21_regs_miter
flatten

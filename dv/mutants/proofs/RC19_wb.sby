# RC19: the recalled flag of a writeback entry resets to 1
#
# The writeback table runs twice at the formal size, the original and the faulty copy, with
# every input shared and free, rst_n included after the first cycle. Every output must match in
# every cycle. The miter also asserts that all other registers and RAM words match, and that the
# recalled flag matches whenever its entry is not free, which lets k-induction close. No input is
# assumed. Task cover reaches the allocation that clears a flag the two copies disagree on and
# the line lookups that read the flag. The depth of 8 lets the base case follow an entry from
# its allocation through a data request to the home taking its line, so a fault in that path is
# refuted with a trace from reset instead of an induction step.
#
# SYNTHESIS is defined for the RAM wrapper alone. It makes a read of the word written in the
# same cycle return the old word instead of X, because the proof would otherwise give each copy
# its own unknown value for that read.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D CHA_FORMAL_SIZE -D SYNTHESIS -F @GOLD_LIST@ @FAULT_FILE@ @PROOFS@/cha_rc19_wb_miter.sv --top cha_rc19_wb_miter
prep -top cha_rc19_wb_miter
flatten

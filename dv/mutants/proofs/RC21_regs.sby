# RC21: PSLVERR's flop resets to 1
#
# The register block, with its error log, runs twice: the original and the faulty copy, with
# every input shared and free and the reset free after the first cycle. Every output must match
# in every cycle, and the harness also asserts every other register of the two copies equal and
# the error flop equal after a setup phase out of reset, which makes the induction close. Task
# guarded assumes the APB4 rule that every access phase follows a setup phase, both out of reset,
# and must pass. Task open drops that rule and must fail. RC21_reach.sby covers the accesses
# that read the error flop.

[tasks]
guarded
open

[options]
guarded: mode prove
guarded: depth 3
guarded: expect pass
open: mode prove
open: depth 3
open: expect fail

[engines]
smtbmc bitwuzla

[script]
guarded: read_slang -DASSUME_APB -F @GOLD_LIST@ @FAULT_FILE@ @PROOFS@/cha_rc21_regs_miter.sv --top cha_rc21_regs_miter
open: read_slang -F @GOLD_LIST@ @FAULT_FILE@ @PROOFS@/cha_rc21_regs_miter.sv --top cha_rc21_regs_miter
prep -top cha_rc21_regs_miter
flatten

# M04: the neighbour's guarantee that M04_region_ctrl.sby assumes
#
# The tracker and the snoop engine, connected as in the top level, with every other input free.
# In every cycle out of reset, the tracker's busy bit must be high for every region for which the
# snoop engine reports a recall queued or outstanding (its idle output low). The filter's
# decisions and victims are taken as the tracker's bound checker asserts them in simulation, and
# region control reports a failure to both units at once, as it does at the top level.
#
# Task formal also assumes that a requester answers only a snoop or recall it has taken at its
# port, and proves the guarantee by k-induction with the invariants of the harness. Task open
# drops that assumption, which the snoop engine now enforces by dropping an answer to a recall
# still queued at its port; its outcome is recorded in survivors.tsv. Task product
# runs only when named. It tries the induction of task formal at the product size and ends with
# an induction counterexample to one of the harness invariants, which are fitted to the formal
# size, so the guarantee is not proved there.

[tasks]
formal: default
open: default
product

[options]
mode prove
formal: depth 3
product: depth 3

[engines]
formal: smtbmc yices
product: smtbmc yices
open: abc pdr

[script]
formal: read_slang -DCHA_FORMAL_SIZE -DANSWER_TAKEN_ONLY -F @GOLD_LIST@ @PROOFS@/cha_m04_guarantee.sv --top cha_m04_guarantee
product: read_slang -DANSWER_TAKEN_ONLY -F @GOLD_LIST@ @PROOFS@/cha_m04_guarantee.sv --top cha_m04_guarantee
open: read_slang -DCHA_FORMAL_SIZE -F @GOLD_LIST@ @PROOFS@/cha_m04_guarantee.sv --top cha_m04_guarantee
prep -top cha_m04_guarantee
flatten
memory_map
opt -fast

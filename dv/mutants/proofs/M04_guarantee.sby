# M04: the neighbour's guarantee that M04_region_ctrl.sby assumes
#
# The tracker and the snoop engine, connected as in the top level, with every other input free.
# In every cycle out of reset, the tracker's busy bit must be high for every region for which the
# snoop engine reports a recall queued or outstanding (its idle output low). The filter's
# decisions and victims are taken as the tracker's bound checker asserts them in simulation, and
# region control reports a failure to both units at once, as it does at the top level.
#
# Both default tasks prove the guarantee by k-induction with the invariants of the harness and of
# cha_tracker_invariants.sv. Task formal also assumes that a requester answers only a snoop or
# recall it has taken at its port. Task open drops that assumption, because the snoop engine
# drops an answer to a recall still queued at its port. Task product runs only when named. It
# tries the induction of task formal at the product size and ends with an induction
# counterexample to one of the harness invariants, which are fitted to the formal size, so the
# guarantee is not proved there. Task reach covers, in the environment of task open, a recall
# queued or outstanding to a region and an answer to a recall still queued at its port.

[tasks]
formal: default
open: default
reach: default
product

[options]
~reach: mode prove
~reach: depth 3
reach: mode cover
reach: depth 16

[engines]
smtbmc yices

[script]
formal: read_slang -DCHA_FORMAL_SIZE -DANSWER_TAKEN_ONLY -F @GOLD_LIST@ @PROOFS@/cha_tracker_invariants.sv @PROOFS@/cha_m04_guarantee.sv --top cha_m04_guarantee
product: read_slang --unroll-limit 100000 -DANSWER_TAKEN_ONLY -F @GOLD_LIST@ @PROOFS@/cha_tracker_invariants.sv @PROOFS@/cha_m04_guarantee.sv --top cha_m04_guarantee
open: read_slang -DCHA_FORMAL_SIZE -F @GOLD_LIST@ @PROOFS@/cha_tracker_invariants.sv @PROOFS@/cha_m04_guarantee.sv --top cha_m04_guarantee
reach: read_slang -DCHA_FORMAL_SIZE -DCOVER_REACH -F @GOLD_LIST@ @PROOFS@/cha_tracker_invariants.sv @PROOFS@/cha_m04_guarantee.sv --top cha_m04_guarantee
prep -top cha_m04_guarantee
flatten
memory_map
opt -fast

# M36: the neighbours' guarantee that M36_entry.sby assumes
#
# A decision reaches an entry from the snoop filter, for a lookup that the tracker formed from the
# entry's opcode, which came from the ingress. Each task proves one link at the formal size by
# k-induction, with every other input of its unit free. Task filter proves that the filter
# decides only lookups it has taken, and that a decision that snoops or recalls with no other
# action, park or allocation wait answers a lookup with the walk opcode. Task tracker assumes
# that, and proves that the tracker offers no second lookup for an entry before its decision and
# that an entry whose lookup was taken is a walk exactly when the lookup carries the walk opcode.
# It also assumes the snoop engine's answers as their bound checkers assert them and that no
# request without an error carries the walk opcode, which task ingress proves. Task reach
# covers both kinds of decision that snoop or recall in the filter task's harness, which shows
# that its assumption leaves them reachable.

[tasks]
filter
tracker
ingress
reach

[options]
reach: mode cover
reach: depth 12
~reach: mode prove
~reach: depth 3

[engines]
smtbmc yices

[script]
filter: read_slang -DCHA_FORMAL_SIZE -F @GOLD_LIST@ @PROOFS@/cha_m36_filter_guarantee.sv --top cha_m36_filter_guarantee
reach: read_slang -DCHA_FORMAL_SIZE -F @GOLD_LIST@ @PROOFS@/cha_m36_filter_guarantee.sv --top cha_m36_filter_guarantee
tracker: read_slang -DCHA_FORMAL_SIZE -F @GOLD_LIST@ @PROOFS@/cha_tracker_invariants.sv @PROOFS@/cha_m36_tracker_guarantee.sv --top cha_m36_tracker_guarantee
ingress: read_slang -DCHA_FORMAL_SIZE -F @GOLD_LIST@ @PROOFS@/cha_ingress_guarantee.sv --top cha_ingress_guarantee
prep
flatten
memory_map
opt -fast

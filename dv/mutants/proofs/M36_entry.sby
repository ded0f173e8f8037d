# M36: the decision activity of a tracker entry ignores a lone snoop or recall, in the entry
#
# The tracker entry, the only reader of the changed term, runs twice at the product size: the
# original and the faulty copy, with every input shared and free. The entry state of the two
# must match in every cycle. Task guarded assumes the snoop filter's guarantee, proved by
# M36_guarantee.sby, that a decision for an entry other than a walk that snoops or recalls also
# carries another action, a park or an allocation wait. Task open drops that assumption and must
# fail.

[tasks]
guarded
open

[options]
mode prove
guarded: expect pass
open: expect fail

[engines]
abc pdr

[script]
read_slang -F @GOLD_LIST@ --top cha_tracker_entry
rename cha_tracker_entry cha_m36_entry_gold
read_slang -F @GATE_LIST@ --top cha_tracker_entry
rename cha_tracker_entry cha_m36_entry_fault
guarded: read_slang -DASSUME_GUARANTEE -F @GOLD_LIST@ @PROOFS@/cha_m36_entry_miter.sv --top cha_m36_entry_miter
open: read_slang -F @GOLD_LIST@ @PROOFS@/cha_m36_entry_miter.sv --top cha_m36_entry_miter
prep -top cha_m36_entry_miter
flatten

# M09: the tracker's busy bit for a region request in its allocation cycle set to 0, at region
# control
#
# Region control, the only reader of the busy vector, runs twice at the product size: once with
# the original vector and once with the faulty one, both formed from free terms in the order the
# tracker writes them. Every output of the two copies must match in every cycle. Task guarded
# assumes the ingress's guarantee, proved by M09_guarantee.sby, that its idle output is low for
# the region of a request in the allocation register. Task open drops that assumption and must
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
guarded: read_slang -DASSUME_GUARANTEE -F @GOLD_LIST@ @PROOFS@/cha_region_ctrl_miter.sv @PROOFS@/cha_m09_region_miter.sv --top cha_m09_region_miter
open: read_slang -F @GOLD_LIST@ @PROOFS@/cha_region_ctrl_miter.sv @PROOFS@/cha_m09_region_miter.sv --top cha_m09_region_miter
prep -top cha_m09_region_miter
flatten

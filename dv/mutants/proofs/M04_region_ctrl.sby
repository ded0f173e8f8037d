# M04: the snoop engine's idle output per region ORed instead of ANDed, at region control
#
# Region control, the only reader of the idle output, runs twice at the product size: once with
# the original idle and once with the faulty one, both formed from free queue and recall terms.
# Every output of the two copies must match in every cycle. Task guarded assumes the tracker's
# guarantee, proved by M04_guarantee.sby, that its busy bit is high for every region with a recall
# queued or outstanding. Task open drops that assumption and must fail.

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
guarded: read_slang -DASSUME_GUARANTEE -F @GOLD_LIST@ @PROOFS@/cha_region_ctrl_miter.sv @PROOFS@/cha_m04_region_miter.sv --top cha_m04_region_miter
open: read_slang -F @GOLD_LIST@ @PROOFS@/cha_region_ctrl_miter.sv @PROOFS@/cha_m04_region_miter.sv --top cha_m04_region_miter
prep -top cha_m04_region_miter
flatten

# Quiesce proof at the formal size
#
# After the same opening, software quiesces region 0 while it owns line 0 dirty, and no
# other requester sends anything. The command completes in cycle 31, so the depth reaches
# the deadline of QUIESCE_BOUND (40) cycles: the quiesce-done interrupt must have risen by
# then, and region 0 must own no line and owe no message. The data beat order of the recall
# answer is the only choice left, so this is one quiesce of one owned line, not a quiesce
# under load.

[options]
mode bmc
depth 74
multiclock off

[engines]
smtbmc yices

[script]
read_slang -DCHA_FORMAL_SIZE -DCHA_PROVE_QUIESCE -F cha_formal.f --top cha_formal_top
prep -top cha_formal_top
flatten
memory_map
opt -fast
splitcells
splitnets -driver
opt_clean
select -set coi t:$check t:$assert t:$assume %u %u %ci*
delete @coi %n
opt_clean

[files]
cha_formal.f

# Response bound with prompt neighbours
#
# Every ready is high and memory answers at once. The host and both regions each send one
# request of their choice in cycles up to 8, with no quiesce and no hang. A line with open
# requests must get its next answer within 28 cycles of its previous answer or of its first
# request. The depth checks the waits up to cycle 31 only, which holds the first answer to a
# request sent early but no wait behind a handover.

[options]
mode bmc
depth 34
timeout 2700
multiclock off

[engines]
abc bmc3

[script]
read_slang -DCHA_FORMAL_SIZE -DCHA_PROVE_RESPONSE_BOUND -GPROMPT=1 -GHANG=0 -GQUIESCE=0 -GMEMORY_ERRORS=0 -GREQUEST_BUDGET=1 -GREQUEST_WINDOW=8 -GRESPONSE_BOUND=28 -F cha_formal.f --top cha_formal_top
script preset.ys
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
preset.ys

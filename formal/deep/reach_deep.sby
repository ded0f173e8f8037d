# Reach of the deep proofs
#
# Cover points with prompt neighbours, one request per requester by cycle 16, regions that
# may hang with a 4-cycle timeout and a free quiesce: a recall answered with data, the host
# granted a line that a region owned, a region failed while it holds a line, poisoned data
# to the host, and a quiesce that completes with traffic in flight.

[options]
mode cover
depth 56
timeout 14400
multiclock off

[engines]
smtbmc yices

[script]
read_slang -DCHA_FORMAL_SIZE -DCHA_COVER_DEEP -GPROMPT=1 -GHANG=1 -GTIMEOUT=4 -GREQUEST_BUDGET=1 -GREQUEST_WINDOW=16 -F cha_formal.f --top cha_formal_top
prep -top cha_formal_top
flatten
memory_map
opt -fast
splitcells
splitnets -driver
opt_clean
select -set coi t:$check t:$cover t:$assume %u %u %ci*
delete @coi %n
opt_clean

[files]
cha_formal.f

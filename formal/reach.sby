# Reachability of the proof scenarios
#
# Cover points in the safety environment: a region owns a line, a recall is answered with
# data, the host is granted a line a region owned before, and region 0 is quiesced while
# it owns a line. Each must be reached within the depth below, so the safety depth covers
# a handover of an owned line.

[options]
mode cover
depth 54
multiclock off

[engines]
smtbmc yices

[script]
read_slang -DCHA_FORMAL_SIZE -DCHA_COVER -F cha_formal.f --top cha_formal_top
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

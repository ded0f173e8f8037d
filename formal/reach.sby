# Reachability of the proof scenarios
#
# Cover points in the safety environment: a region owns a line (cycle 29), region 0 is
# quiesced while it owns a line (33), a recall is answered with data (42), and the host is
# granted a line a region owned before (54). Each must be reached within the depth below.

[options]
mode cover
depth 56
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

# Reach of the free safety depth
#
# Cover points in the environment of rc_safety.sby: a line filled, stored, recalled with
# its data and filled again. Each must be reached within the depth of rc_safety.sby in the continuous-integration set.

[options]
mode cover
depth 40
timeout 1800
multiclock off

[engines]
smtbmc yices

[script]
read_slang -DCHA_FORMAL_SIZE -DCHA_RC_COVER -F cha_rc_formal.f --top cha_rc_formal_top
prep -top cha_rc_formal_top
flatten
memory_map
opt -fast
# Map to gates first, so that the cone of the properties leaves out the data paths
techmap
opt -fast
splitcells
splitnets -driver
opt_clean
select -set coi t:$check t:$cover t:$assume %u %u %ci*
delete @coi %n
opt_clean
# A RAM read in the cycle its word is written returns x, so every x becomes a free value
setundef -anyseq

[files]
cha_rc_formal.f

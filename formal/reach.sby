# Reach of the safety depths
#
# Cover points in the environment of safety_prompt.sby, with regions that may hang and a
# 4-cycle timeout. Each must be reached within the depth.

[options]
mode cover
depth 46
timeout 900
multiclock off

[engines]
smtbmc yices

[script]
read_slang -DCHA_FORMAL_SIZE -DCHA_COVER -GPROMPT=1 -GHANG=1 -GQUIESCE=1 -GTIMEOUT=4 -GREQUEST_BUDGET=1 -GREQUEST_WINDOW=16 -F cha_formal.f --top cha_formal_top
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
